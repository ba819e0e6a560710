// =============================================================================
// tests_flash_sequencer.svh: directed and random sequencer tests
// =============================================================================

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
function automatic queue_op_t end_op();
  return make_op(QOP_END, 0, '0);
endfunction

task automatic run_and_check(queue_op_t ops[$], logic back_to_back);
  int from;
  expect_command(ops);
  from = got_trace.size();
  run_command(ops);
  if (back_to_back) check_back_to_back(from);
endtask

task automatic finish_checks();
  wait_cycles(10);
  compare_results();
  compare_trace();
endtask

function automatic int count_kind(trace_kind_e kind, int from);
  int count;
  count = 0;
  for (int i = from; i < got_trace.size(); i++) if (got_trace[i].kind == kind) count++;
  return count;
endfunction

// Random D with a few programmed bits, so needs per bit matter
function automatic data_t sparse_word();
  return random_word() | random_word();
endfunction

// -----------------------------------------------------------------------------
// Reads
// -----------------------------------------------------------------------------
task automatic test_read_back_to_back();
  queue_op_t ops[$];
  int a;
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  load_model();
  for (int i = 0; i < 60; i++) begin
    a = $urandom_range(WORDS - 1);
    ops.push_back(make_op(
                  QOP_READ, a, ($urandom_range(1) == 1) ? cfg_content[a] : random_word(), i % 4));
  end
  ops.push_back(end_op());
  run_and_check(ops, 1'b1);
  finish_checks();
endtask

// -----------------------------------------------------------------------------
// Program
// -----------------------------------------------------------------------------
task automatic program_words(int count, int need_max, logic back_to_back);
  queue_op_t ops[$];
  data_t d;
  int a;
  for (int i = 0; i < count; i++) begin
    a = i * 9 + 3;
    d = sparse_word();
    for (int b = 0; b < data_bits; b++) cfg_prog_need[a][b] = $urandom_range(need_max, 1);
    ops.push_back(make_op(QOP_PROGRAM, a, d, 0));
    ops.push_back(make_op(QOP_READ, a, d, 1));
    ops.push_back(make_op(QOP_READ, a + 1, ONES, 2));
  end
  ops.push_back(end_op());
  run_and_check(ops, back_to_back);
endtask

task automatic test_program_single();
  load_model();
  program_words(6, 1, 1'b1);
  finish_checks();
  foreach (got_res[i])
    if (got_res[i].kind == RES_PROGRAM)
      check_that(got_res[i].pulses == 1, "program took more pulses");
endtask

task automatic test_program_multi();
  int multi;
  set_max(8, 8, 4);
  load_model();
  program_words(8, 5, 1'b1);
  finish_checks();
  multi = 0;
  foreach (got_res[i]) if (got_res[i].kind == RES_PROGRAM && got_res[i].pulses > 1) multi++;
  check_that(multi != 0, "no program needed a second pulse");
endtask

task automatic test_program_exhaust();
  queue_op_t ops[$];
  data_t d;
  set_max(4, 8, 4);
  load_model();
  d = sparse_word();
  for (int b = 0; b < data_bits; b++) cfg_prog_need[20][b] = $urandom_range(3, 1);
  cfg_prog_need[20][5] = 9;
  d[5] = 1'b0;
  ops.push_back(make_op(QOP_PROGRAM, 20, d, 1));
  ops.push_back(make_op(QOP_READ, 20, d, 2));
  ops.push_back(end_op());
  run_and_check(ops, 1'b1);

  // A maximum of 0 acts as 1
  set_max(0, 8, 4);
  ops.delete();
  d = sparse_word();
  d[0] = 1'b0;
  for (int b = 0; b < data_bits; b++) cfg_prog_need[40][b] = 2;
  ops.push_back(make_op(QOP_PROGRAM, 40, d, 3));
  ops.push_back(end_op());
  run_and_check(ops, 1'b1);
  finish_checks();
  check_that(got_res[0].fail && got_res[0].pulses == 4, "exhaustion at 4 pulses");
  check_that(got_res[3].fail && got_res[3].pulses == 1, "maximum 0 runs one pulse");
endtask

// -----------------------------------------------------------------------------
// Erase
// -----------------------------------------------------------------------------
task automatic test_erase_resume();
  queue_op_t ops[$];
  int base;
  int erases;
  base = 1 * SECTOR_WORDS;
  for (int o = 0; o < sector_words; o++) cfg_content[base+o] = random_word();
  cfg_erase_need[base+5]  = 2;
  cfg_erase_need[base+20] = 3;
  cfg_erase_need[base+21] = 2;
  set_max(8, 8, 4);
  load_model();
  ops.push_back(make_op(QOP_ERASE, base, ONES, 0));
  ops.push_back(end_op());
  run_and_check(ops, 1'b1);
  ops.delete();
  for (int o = 0; o < sector_words; o += 3) ops.push_back(make_op(QOP_READ, base + o, ONES, 0));
  ops.push_back(end_op());
  run_and_check(ops, 1'b1);
  finish_checks();
  erases = count_kind(TR_ERASE, 0);
  check_that(erases == 3, $sformatf("%0d erase pulses, expected 3", erases));
endtask

task automatic test_erase_exhaust();
  queue_op_t ops[$];
  int base;
  base = 2 * SECTOR_WORDS;
  for (int o = 0; o < sector_words; o++) cfg_content[base+o] = random_word();
  cfg_erase_need[base+7] = 5;
  cfg_oe_mask[base+9]    = 72'h1;
  set_max(8, 3, 4);
  load_model();
  ops.push_back(make_op(QOP_ERASE, base, ONES, 0));
  ops.push_back(end_op());
  run_and_check(ops, 1'b1);
  finish_checks();
  check_that(got_res.size() == 2 && got_res[0].kind == RES_ERASE && got_res[0].pulses == 3,
             "erase exhaustion record");
  // Every failing verify of word 7 also leaves one dropped read of word 8
  check_that(count_kind(TR_READ, 0) == 7 + 3 + 3, "sweep went on after the erase failed");
endtask

task automatic test_over_erase();
  queue_op_t ops[$];
  int base;
  int repaired;
  base = 2 * SECTOR_WORDS;
  cfg_oe_mask[base+0] = 72'h8000_0000_0000_0001;
  cfg_soft_need[base+0] = 1;
  cfg_oe_mask[base+3] = random_word();
  cfg_soft_need[base+3] = 2;
  cfg_oe_mask[base+10] = 72'h3 << 70;
  cfg_soft_need[base+10] = 4;
  cfg_oe_mask[base+31] = 72'h10;
  cfg_soft_need[base+31] = 9;
  cfg_erase_need[base+12] = 2;
  set_max(8, 8, 4);
  load_model();
  ops.push_back(make_op(QOP_ERASE, base, ONES, 0));
  ops.push_back(make_op(QOP_READ, base + 3, ONES, 0));
  ops.push_back(end_op());
  run_and_check(ops, 1'b1);
  finish_checks();
  repaired = 0;
  foreach (got_res[i]) if (got_res[i].kind == RES_REPAIRED) repaired++;
  check_that(repaired == 4, "over-erase repairs");
  check_that(got_res[4].kind == RES_OVER_ERASE && got_res[4].pulses == 4, "over-erase exhaustion");
endtask

// Failing words at the ends of both sweeps
task automatic test_sweep_edges();
  queue_op_t ops[$];
  int base;
  int last;
  base = 3 * SECTOR_WORDS;
  last = base + SECTOR_WORDS - 1;
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  cfg_erase_need[last]             = 2;
  cfg_oe_mask[last-1]              = 72'h100;
  cfg_oe_mask[last]                = 72'h3 << 40;
  cfg_soft_need[last]              = 2;
  cfg_erase_need[2*SECTOR_WORDS-1] = 4;
  set_max(8, 8, 4);
  load_model();
  ops.push_back(make_op(QOP_ERASE, base, ONES, 0));
  ops.push_back(make_op(QOP_READ, last, ONES, 1));
  ops.push_back(end_op());
  run_and_check(ops, 1'b1);
  set_max(8, 2, 4);
  ops.delete();
  ops.push_back(make_op(QOP_ERASE, SECTOR_WORDS, ONES, 0));
  ops.push_back(make_op(QOP_READ, 0, cfg_content[0], 1));
  ops.push_back(end_op());
  run_and_check(ops, 1'b1);
  finish_checks();
  check_that(dropped_seen == 4, $sformatf("%0d dropped sweep reads, expected 4", dropped_seen));
endtask

task automatic test_mass_erase();
  queue_op_t ops[$];
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  cfg_erase_need[40]  = 2;
  cfg_erase_need[100] = 3;
  cfg_oe_mask[77]     = 72'h5;
  cfg_soft_need[77]   = 1;
  set_max(8, 8, 4);
  load_model();
  ops.push_back(make_op(QOP_ERASE, 0, ONES, 0, 1'b1));
  ops.push_back(end_op());
  run_and_check(ops, 1'b1);
  finish_checks();
  check_that(count_kind(TR_ERASE, 0) == 3, "mass erase pulses");
endtask

// -----------------------------------------------------------------------------
// Watchdog
// -----------------------------------------------------------------------------
task automatic test_watchdog();
  queue_op_t ops[$];
  data_t d;
  longint begin_cycle;
  load_model();

  // Busy stuck before the first op
  cfg_stuck_busy <= 1'b1;
  d = random_word();
  ops.push_back(make_op(QOP_READ, 5, d, 1));
  ops.push_back(make_op(QOP_READ, 6, d, 2));
  ops.push_back(make_op(QOP_PROGRAM, 7, d, 3));
  ops.push_back(end_op());
  exp_res.push_back(make_res(RES_TIMEOUT, 1'b1, 5, 1, 0, '0, d, END_OK));
  exp_res.push_back(make_res(RES_END, 1'b0, '0, '0, 0, '0, '0, END_TIMEOUT));
  begin_cycle = cycle;
  run_command(ops);
  check_that(cycle - begin_cycle >= longint'(WATCHDOG_LIMIT), "timeout came too early");
  check_that(got_res_cycle[1] == got_res_cycle[0] + 1, "end did not follow the timeout at once");
  check_that(got_trace.size() == 0, "macro accessed with busy stuck");
  wait_cycles(10);
  check_that(op_q.size() == 0, "queue not flushed after the timeout");

  // The next command waits for busy low again
  fork
    begin
      wait_cycles(15);
      cfg_stuck_busy <= 1'b0;
    end
  join_none
  ops.delete();
  ops.push_back(make_op(QOP_READ, 9, ONES, 0));
  ops.push_back(end_op());
  expect_command(ops);
  run_command(ops);

  // Busy stuck after a program pulse
  cfg_stuck_after_prog = 1'b1;
  ops.delete();
  d = sparse_word();
  ops.push_back(make_op(QOP_PROGRAM, 12, d, 2));
  ops.push_back(make_op(QOP_READ, 12, d, 3));
  ops.push_back(end_op());
  exp_trace.push_back(trace_entry(TR_PROG, 12, MARGIN_NORMAL, d, 1'b0, prog_cycles()));
  exp_res.push_back(make_res(RES_TIMEOUT, 1'b1, 12, 2, 0, '0, d, END_OK));
  exp_res.push_back(make_res(RES_END, 1'b0, '0, '0, 0, '0, '0, END_TIMEOUT));
  run_command(ops);
  check_that(!seq_pins.prog && !seq_pins.read && !seq_pins.erase,
             "strobe left high after a timeout");
  finish_checks();
  cfg_stuck_after_prog = 1'b0;
endtask

// -----------------------------------------------------------------------------
// Abort
// -----------------------------------------------------------------------------
task automatic pulse_abort();
  abort <= 1'b1;
  @(posedge clk);
  abort <= 1'b0;
endtask

// Records before the end are a prefix of the reference, the end is ABORTED
task automatic check_aborted(int from);
  int count;
  count = got_res.size() - from;
  check_that(count >= 1 && got_res[$].kind == RES_END && got_res[$].end_code == END_ABORTED,
             "no aborted end record");
  for (int i = 0; i < count - 1; i++) begin
    checks++;
    if (got_res[from+i] != exp_res[i])
      fail($sformatf(
           "record %0d before the abort: got %s, expected %s",
           i,
           res_text(
               got_res[from+i]
           ),
           res_text(
               exp_res[i]
           )
           ));
  end
  check_that(!(seq_pins.read || seq_pins.prog || seq_pins.erase || seq_pins.erase_mass ||
               seq_pins.suspend), "pins active after the aborted end");
endtask

// Runs a command, aborts it when the chosen condition holds
task automatic abort_case(string where, queue_op_t ops[$]);
  int   from;
  int   limit;
  logic hit;
  from = got_res.size();
  exp_res.delete();
  expect_command(ops);
  stage_ops = ops;
  cmd_req++;
  hit = 1'b0;
  for (limit = 0; limit < 5000 && !hit; limit++) begin
    @(posedge clk);
    case (where)
      "idle": hit = halted;
      "read": hit = seq_pins.read && got_trace.size() > 4;
      "pulse": hit = seq_pins.prog && prog_q;
      "erase": hit = seq_pins.erase && !seq_pins.suspend && erase_q;
      "recovery": hit = prog_q && !seq_pins.prog && !yield;
      "sweep":
      hit = seq_pins.read && seq_pins.margin == MARGIN_ERASE_VERIFY && got_trace.size() > 6;
      "soft": hit = seq_pins.prog && seq_pins.margin == MARGIN_OVER_ERASE;
      "parked": hit = yield && seq_pins.erase && seq_pins.suspend && arb_read;
      "split":
      hit = yield && !seq_pins.prog && arb_read && got_trace.size() > 0 &&
                        got_trace[$].kind == TR_PROG;
      default: fail("unknown abort case");
    endcase
  end
  if (!hit) fail($sformatf("abort case %s never reached", where));
  pulse_abort();
  for (limit = 0; limit < 5000; limit++) begin
    if (got_res.size() > from && got_res[$].kind == RES_END) break;
    if (where == "parked" && preempt && (!seq_pins.erase || !seq_pins.suspend))
      fail("parked erase touched while the arbiter holds the macro");
    @(posedge clk);
  end
  wait_cycles(3);
  check_aborted(from);
endtask

task automatic test_abort();
  queue_op_t ops[$];
  data_t d;
  int from;
  set_widths(12, 6, 4, 3);
  load_model();
  check_latency  = 1'b0;
  d              = sparse_word();

  // Waiting in halt mode
  halt_mode      = 1'b1;
  continue_delay = 100000;
  ops.push_back(make_op(QOP_READ, 3, d, 0));
  ops.push_back(make_op(QOP_READ, 4, ONES, 1));
  ops.push_back(end_op());
  abort_case("idle", ops);
  halt_mode      = 1'b0;
  continue_delay = 20;
  wait_cycles(5);

  // Read in flight
  ops.delete();
  for (int i = 0; i < 20; i++) ops.push_back(make_op(QOP_READ, i, ONES, 0));
  ops.push_back(end_op());
  abort_case("read", ops);

  // Program pulse and its recovery
  ops.delete();
  ops.push_back(make_op(QOP_READ, 30, ONES, 0));
  ops.push_back(make_op(QOP_PROGRAM, 31, d, 1));
  ops.push_back(end_op());
  abort_case("pulse", ops);
  load_model();
  abort_case("recovery", ops);
  load_model();

  // Erase pulse, verify sweep and soft program
  ops.delete();
  ops.push_back(make_op(QOP_ERASE, SECTOR_WORDS, ONES, 0));
  ops.push_back(end_op());
  abort_case("erase", ops);
  load_model();
  abort_case("sweep", ops);
  cfg_oe_mask[SECTOR_WORDS+2]   = 72'hff;
  cfg_soft_need[SECTOR_WORDS+2] = 3;
  load_model();
  abort_case("soft", ops);
  load_model();

  // Parked erase held by the arbiter, then a split program
  arb_keep_max = 25;
  arb_pulse_req++;
  abort_case("parked", ops);
  wait_cycles(200);
  load_model();
  ops.delete();
  ops.push_back(make_op(QOP_PROGRAM, 33, d, 1));
  ops.push_back(end_op());
  arb_pulse_req++;
  abort_case("split", ops);
  wait_cycles(300);

  // An abort after the end record is ignored
  load_model();
  exp_res.delete();
  ops.delete();
  ops.push_back(make_op(QOP_READ, 3, ONES, 0));
  ops.push_back(end_op());
  from = got_res.size();
  run_command(ops);
  pulse_abort();
  wait_cycles(50);
  check_that(got_res.size() == from + 2, "abort after the end produced a record");
endtask

// Random ops, functional traffic and an abort at a random time
task automatic test_abort_random();
  queue_op_t ops[$];
  int from;
  int base;
  int a;
  int delay;
  data_t d;
  set_widths(7, 5, 4, 3);
  set_max(6, 4, 4);
  check_latency  = 1'b0;
  arb_rate       = 40;
  arb_pulse_rate = 150;
  arb_keep_max   = 4;
  for (int iteration = 0; iteration < 20; iteration++) begin
    for (int w = 0; w < words; w++) begin
      cfg_content[w]    = random_word();
      cfg_erase_need[w] = ($urandom_range(7) == 0) ? 2 : 1;
      cfg_oe_mask[w]    = ($urandom_range(7) == 0) ? data_t'(3) << $urandom_range(60) : '0;
      cfg_soft_need[w]  = $urandom_range(3, 1);
      for (int b = 0; b < data_bits; b++) cfg_prog_need[w][b] = $urandom_range(2, 1);
    end
    load_model();
    base = $urandom_range(SECTORS - 1) * SECTOR_WORDS;
    ops.delete();
    if ($urandom_range(1) == 1) begin
      ops.push_back(make_op(QOP_ERASE, base, ONES, 0));
    end else begin
      for (int i = 0; i < 5; i++) begin
        a = base + $urandom_range(SECTOR_WORDS - 1);
        d = sparse_word();
        ops.push_back(make_op(QOP_READ, a, cfg_content[a], 0));
        ops.push_back(make_op(QOP_PROGRAM, a, d & cfg_content[a], 1));
      end
    end
    ops.push_back(end_op());
    exp_res.delete();
    expect_command(ops);
    from = got_res.size();
    stage_ops = ops;
    cmd_req++;
    delay = $urandom_range(300, 3);
    for (int i = 0; i < delay && got_res.size() == from; i++) @(posedge clk);
    for (int i = 0; i < delay && !(got_res.size() > from && got_res[$].kind == RES_END); i++)
    @(posedge clk);
    if (got_res.size() > from && got_res[$].kind == RES_END) begin
      for (int i = 0; i < exp_res.size(); i++)
      check_that(got_res[from+i].kind == exp_res[i].kind, "record of a finished command");
    end else begin
      pulse_abort();
      for (int i = 0; i < 5000 && !(got_res.size() > from && got_res[$].kind == RES_END); i++)
      @(posedge clk);
      wait_cycles(2);
      if (got_res[$].end_code == END_OK) begin
        for (int i = 0; i < exp_res.size(); i++)
        check_that(got_res[from+i] == exp_res[i], "record of a command the abort missed");
      end else begin
        check_aborted(from);
      end
    end
    wait_cycles($urandom_range(40));
  end
  arb_rate       = 0;
  arb_pulse_rate = 0;
  wait_cycles(100);
endtask

// -----------------------------------------------------------------------------
// Abort of a mass erase
// -----------------------------------------------------------------------------
logic after_abort_watch = 1'b0;
logic after_abort = 1'b0;

// No pulse may start or resume between an abort and the end record
always @(posedge clk) begin
  if (after_abort && ((seq_pins.prog && !prog_q) || (seq_pins.erase && !erase_q) ||
                      (seq_pins.erase && erase_q && suspend_q && !seq_pins.suspend)))
    fail("pulse started after the abort");
  if (!rst_n || !after_abort_watch || start || (result_valid && result.kind == RES_END))
    after_abort <= 1'b0;
  else if (abort) after_abort <= 1'b1;
end

// Aborts a command a fixed number of cycles after the functional port has
// released a preempted pulse
task automatic abort_after_release(queue_op_t ops[$], int delay);
  int from;
  int limit;
  from = got_res.size();
  exp_res.delete();
  expect_command(ops);
  arb_pulse_req++;
  stage_ops = ops;
  cmd_req++;
  for (limit = 0; limit < 5000 && !(preempt_q && !preempt); limit++) @(posedge clk);
  if (limit == 5000) fail("no functional read during the pulse");
  wait_cycles(delay);
  pulse_abort();
  for (limit = 0; limit < 5000 && !(got_res.size() > from && got_res[$].kind == RES_END); limit++)
    @(posedge clk);
  wait_cycles(3);
  check_aborted(from);
endtask

task automatic test_abort_mass_erase();
  queue_op_t ops[$];
  int suspended;
  set_widths(6, 4, 5, 3);
  set_max(8, 8, 4);
  check_latency     = 1'b0;
  after_abort_watch = 1'b1;
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  cfg_erase_need[70] = 2;
  cfg_oe_mask[90]    = 72'h30;
  cfg_soft_need[90]  = 2;
  ops.push_back(make_op(QOP_ERASE, 0, ONES, 0, 1'b1));
  ops.push_back(end_op());

  // Erase pulse, verify sweep and soft program
  load_model();
  abort_case("erase", ops);
  load_model();
  abort_case("sweep", ops);
  load_model();
  abort_case("soft", ops);

  // Parked, then around the resume of the suspended pulse
  // The abort is stepped over the cycles after the release, because the erase
  // waits to resume with the grant returned for a single cycle.
  load_model();
  arb_keep_max = 25;
  arb_pulse_req++;
  abort_case("parked", ops);
  wait_cycles(200);
  arb_keep_max = 1;
  suspended    = suspends;
  for (int delay = 0; delay < 8; delay++) begin
    load_model();
    abort_after_release(ops, delay);
    wait_cycles(20);
  end
  check_that(suspends != suspended, "mass erase never suspended");

  // A clean mass erase afterwards
  load_model();
  exp_res.delete();
  expect_command(ops);
  run_command(ops);
  wait_cycles(10);
  after_abort_watch = 1'b0;
  check_that(got_res.size() >= exp_res.size(), "clean mass erase lost records");
  for (int i = 0; i < exp_res.size(); i++) begin
    result_t g;
    g = got_res[got_res.size()-exp_res.size()+i];
    checks++;
    if (g.kind != exp_res[i].kind || (g.kind != RES_END && g != exp_res[i]))
      fail($sformatf(
           "clean mass erase record %0d: got %s, expected %s", i, res_text(g), res_text(exp_res[i])
           ));
  end
endtask

// -----------------------------------------------------------------------------
// Busy watchdog restart
// -----------------------------------------------------------------------------
int busy_wait_total = 0;
int busy_wait_run = 0;
int busy_wait_longest = 0;

// Busy cycles with no pulse applied, while the sequencer has a command
always @(posedge clk) begin
  if (seq_busy && model_busy && !applied) begin
    busy_wait_total++;
    busy_wait_run++;
    if (busy_wait_run > busy_wait_longest) busy_wait_longest = busy_wait_run;
  end else begin
    busy_wait_run = 0;
  end
end

function automatic logic any_timeout(int from);
  for (int i = from; i < got_res.size(); i++)
  if (got_res[i].kind == RES_TIMEOUT || (got_res[i].kind == RES_END &&
                                           got_res[i].end_code == END_TIMEOUT))
    return 1'b1;
  return 1'b0;
endfunction

// Aborts at a given cycle after the first read of a command starts
task automatic abort_after_read(queue_op_t ops[$], int delay, output logic late_abort);
  int from;
  int reads;
  int limit;
  from  = got_res.size();
  reads = count_kind(TR_READ, 0);
  exp_res.delete();
  expect_command(ops);
  stage_ops = ops;
  cmd_req++;
  for (limit = 0; limit < 5000 && count_kind(TR_READ, 0) == reads; limit++) @(posedge clk);
  if (limit == 5000) fail("read never started");
  wait_cycles(delay);
  pulse_abort();
  for (limit = 0; limit < 5000 && !(got_res.size() > from && got_res[$].kind == RES_END); limit++)
    @(posedge clk);
  wait_cycles(3);
  check_that(!any_timeout(from),
             $sformatf("timeout after an abort %0d cycles into the read", delay));
  late_abort = 1'b0;
  if (got_res[$].end_code == END_ABORTED) begin
    check_aborted(from);
    late_abort = got_res.size() - from == exp_res.size();
  end else begin
    check_that(got_res.size() - from == exp_res.size(), "records of a command the abort missed");
  end
endtask

task automatic test_watchdog_restart();
  queue_op_t ops[$];
  data_t d;
  int a;
  int from;
  int late;
  logic late_abort;
  set_widths(4, 3, 2, 1);
  set_max(8, 8, 4);

  // Many waits of three quarters of the limit in one command
  cfg_recovery_extra = WATCHDOG_LIMIT * 3 / 4 - T_HV;
  cfg_start_busy     = WATCHDOG_LIMIT * 3 / 4;
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  for (int o = 0; o < sector_words; o++) cfg_content[SECTOR_WORDS+o] = ONES;
  cfg_content[2*SECTOR_WORDS+4]    = 72'h0;
  cfg_erase_need[2*SECTOR_WORDS+4] = 2;
  cfg_oe_mask[2*SECTOR_WORDS+9]    = 72'h1;
  cfg_soft_need[2*SECTOR_WORDS+9]  = 2;
  load_model();
  ops.push_back(make_op(QOP_ERASE, 2 * SECTOR_WORDS, ONES, 0));
  for (int i = 0; i < 6; i++) begin
    a = SECTOR_WORDS + 5 * i;
    d = sparse_word();
    for (int b = 0; b < data_bits; b++) cfg_prog_need[a][b] = $urandom_range(2, 1);
    ops.push_back(make_op(QOP_PROGRAM, a, d, 1));
    ops.push_back(make_op(QOP_READ, a, d, 2));
  end
  ops.push_back(end_op());
  busy_wait_total   = 0;
  busy_wait_longest = 0;
  run_and_check(ops, 1'b0);
  finish_checks();
  $display("  busy wait %0d cycles in all, longest %0d", busy_wait_total, busy_wait_longest);
  check_that(!any_timeout(0), "timeout in a run of short waits");
  check_that(busy_wait_longest < WATCHDOG_LIMIT, "a single wait reached the limit");
  check_that(busy_wait_total >= 10 * WATCHDOG_LIMIT, "waits did not add up past the limit");

  // Abort of a pulse that followed a long wait, with a long wait of its own
  cfg_recovery_extra = 0;
  cfg_start_busy     = WATCHDOG_LIMIT * 3 / 4;
  cfg_abort_busy     = WATCHDOG_LIMIT / 2;
  ops.delete();
  ops.push_back(make_op(QOP_PROGRAM, 40, sparse_word(), 0));
  ops.push_back(end_op());
  load_model();
  from = got_res.size();
  abort_case("pulse", ops);
  check_that(!any_timeout(from), "timeout after the abort of a program pulse");
  ops.delete();
  ops.push_back(make_op(QOP_ERASE, SECTOR_WORDS, ONES, 0, 1'b1));
  ops.push_back(end_op());
  load_model();
  from = got_res.size();
  abort_case("erase", ops);
  check_that(!any_timeout(from), "timeout after the abort of an erase pulse");

  // Abort stepped over the end of a read that followed a long wait
  // The end op holds the sequencer for one cycle only, so several offsets are
  // needed to land an abort on it.
  ops.delete();
  ops.push_back(make_op(QOP_READ, 17, ONES, 0));
  ops.push_back(end_op());
  late = 0;
  for (int delay = 0; delay < 6; delay++) begin
    load_model();
    abort_after_read(ops, delay, late_abort);
    if (late_abort) late++;
    wait_cycles(WATCHDOG_LIMIT);
  end
  check_that(late != 0, "no abort landed after the last op");
  cfg_start_busy = 0;
  cfg_abort_busy = 0;
endtask

// -----------------------------------------------------------------------------
// Halt mode
// -----------------------------------------------------------------------------
logic halt_watch = 1'b0;

always @(posedge clk) begin
  if (halt_watch && halted && ((read_start && !yield) || (seq_pins.prog && !prog_q)))
    fail("macro operation started while halted");
end

task automatic test_halt();
  queue_op_t ops[$];
  data_t d;
  set_max(2, 8, 4);
  halt_mode      = 1'b1;
  continue_delay = 25;
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  cfg_content[50] = ONES;
  for (int b = 0; b < data_bits; b++) cfg_prog_need[50][b] = 3;
  load_model();
  d = sparse_word();
  d[0] = 1'b0;
  halt_watch = 1'b1;
  ops.push_back(make_op(QOP_READ, 10, cfg_content[10], 0));
  ops.push_back(make_op(QOP_READ, 11, ~cfg_content[11], 1));
  ops.push_back(make_op(QOP_PROGRAM, 50, d, 2));
  ops.push_back(make_op(QOP_READ, 12, cfg_content[12], 3));
  ops.push_back(make_op(QOP_READ, 13, ~cfg_content[13], 0));
  ops.push_back(end_op());
  run_and_check(ops, 1'b0);
  finish_checks();
  check_that(halts == 3, $sformatf("%0d halts, expected 3", halts));
  check_that(got_res_cycle[$] - got_res_cycle[got_res_cycle.size()-2] >= longint'(continue_delay),
             "end record did not wait for continue");
  halt_watch = 1'b0;
  halt_mode  = 1'b0;
endtask

// -----------------------------------------------------------------------------
// Preemption
// -----------------------------------------------------------------------------
localparam int PREEMPT_MIN_ROUNDS = 3;
localparam int PREEMPT_MAX_ROUNDS = 24;

function automatic bit all_cases_hit();
  for (int kind = 0; kind < HIT_KINDS; kind++) if (hits[kind] == 0) return 1'b0;
  return 1'b1;
endfunction

task automatic test_preempt_random();
  queue_op_t ops[$];
  int rounds;
  int sector;
  int base;
  int a;
  data_t d;
  set_widths(7, 5, 6, 3);
  set_max(6, 4, 4);
  for (int w = 0; w < words; w++) begin
    cfg_content[w]    = random_word();
    cfg_erase_need[w] = ($urandom_range(9) == 0) ? $urandom_range(3, 2) : 1;
    if ($urandom_range(11) == 0) begin
      cfg_oe_mask[w]   = data_t'(1) << $urandom_range(DATA_W - 1);
      cfg_soft_need[w] = $urandom_range(5, 1);
    end
    for (int b = 0; b < data_bits; b++) cfg_prog_need[w][b] = $urandom_range(4, 1);
  end
  load_model();
  arb_rate       = 40;
  arb_pulse_rate = 120;
  arb_keep_max   = 3;
  // Rounds run until every case is hit, because soft program windows are rare
  rounds = 0;
  while (rounds < PREEMPT_MIN_ROUNDS || !all_cases_hit()) begin
    if (rounds == PREEMPT_MAX_ROUNDS)
      fail($sformatf("preemption cases still missing after %0d rounds", rounds));
    rounds++;
    sector = $urandom_range(SECTORS - 1);
    base   = sector * SECTOR_WORDS;
    ops.delete();
    ops.push_back(make_op(QOP_ERASE, base, ONES, 0));
    ops.push_back(end_op());
    run_and_check(ops, 1'b0);
    ops.delete();
    for (int i = 0; i < 6; i++) begin
      a = base + $urandom_range(SECTOR_WORDS - 1);
      d = sparse_word();
      ops.push_back(make_op(QOP_READ, a, ONES, 0));
      ops.push_back(make_op(QOP_PROGRAM, a, d, 1));
      ops.push_back(make_op(QOP_READ, a, d, 2));
    end
    ops.push_back(end_op());
    run_and_check(ops, 1'b0);
  end
  arb_rate       = 0;
  arb_pulse_rate = 0;
  wait_cycles(50);
  finish_checks();
  $display("rounds %0d, functional reads %0d, split program pulses %0d, suspends %0d, worst wait %0d",
           rounds, arb_reads, splits, suspends, arb_worst);
  $display("requests in read %0d, sweep %0d, program %0d, soft %0d, erase %0d, recovery %0d",
           hits[HIT_READ], hits[HIT_SWEEP], hits[HIT_PROGRAM], hits[HIT_SOFT], hits[HIT_ERASE],
           hits[HIT_RECOVERY]);
  check_that(splits != 0 && suspends != 0 && arb_reads >= 20, "preemption not exercised");
  for (int kind = 0; kind < HIT_KINDS; kind++)
    check_that(hits[kind] != 0, $sformatf("no functional read landed in case %0d", kind));
endtask

// Preempt in the last and in the second-to-last cycle of each pulse kind
task automatic preempt_at_end(trace_kind_e kind, int width, int offset);
  int count;
  int last;
  longint rise;
  last  = width - 1 - offset;
  count = count_kind(kind, 0);
  for (int i = 0; i < 5000; i++) begin
    @(posedge clk);
    if (count_kind(kind, 0) > count) break;
  end
  for (int i = got_trace.size() - 1; i >= 0; i--) begin
    if (got_trace[i].kind == kind) begin
      rise = got_trace[i].start;
      break;
    end
  end
  arb_directed = rise + longint'(last);
endtask

task automatic test_preempt_last();
  queue_op_t ops[$];
  data_t d;
  int base;
  int prog_index;
  set_widths(8, 5, 3, 2);
  set_max(8, 8, 4);
  base = 3 * SECTOR_WORDS;
  for (int b = 0; b < data_bits; b++) cfg_prog_need[base+4][b] = 2;
  cfg_erase_need[base+1] = 2;
  cfg_oe_mask[base+6]    = 72'h30;
  cfg_soft_need[base+6]  = 2;
  load_model();
  arb_keep_max = 1;
  d = sparse_word();
  d[1] = 1'b0;
  ops.push_back(make_op(QOP_ERASE, base, ONES, 0));
  ops.push_back(end_op());
  expect_command(ops);
  stage_ops = ops;
  cmd_req++;
  preempt_at_end(TR_ERASE, erase_cycles(), 0);
  preempt_at_end(TR_ERASE, erase_cycles(), 1);
  preempt_at_end(TR_PROG, soft_cycles(), 0);
  preempt_at_end(TR_PROG, soft_cycles(), 1);
  for (int i = 0; i < 5000 && !(got_res.size() > 0 && got_res[$].kind == RES_END); i++)
    @(posedge clk);

  ops.delete();
  ops.push_back(make_op(QOP_PROGRAM, base + 4, d, 0));
  ops.push_back(end_op());
  expect_command(ops);
  prog_index = got_trace.size();
  stage_ops  = ops;
  cmd_req++;
  preempt_at_end(TR_PROG, prog_cycles(), 0);
  preempt_at_end(TR_PROG, prog_cycles(), 1);
  for (int i = 0; i < 5000 && got_res[$].kind != RES_END; i++) @(posedge clk);
  wait_cycles(20);
  finish_checks();

  // Erase: 2 pulses, soft: 2 pulses, program: 2 pulses
  check_that(got_trace[0].segments == 1, "preempt in the last erase cycle suspended the erase");
  check_that(count_kind(TR_ERASE, 0) == 2, "erase pulse count");
  for (int i = 0; i < got_trace.size(); i++) begin
    if (got_trace[i].kind == TR_ERASE && i > 0)
      check_that(got_trace[i].segments == 2, "preempt before the last erase cycle did not suspend");
  end
  check_that(got_trace[prog_index].segments == 1, "preempt in the last program cycle split it");
  check_that(got_trace[prog_index+2].segments == 2,
             "preempt before the last cycle did not split");
  check_that(arb_reads == 6, $sformatf("%0d functional reads, expected 6", arb_reads));
endtask

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
task automatic reset_then_read(int length);
  queue_op_t ops[$];
  reset_dut(length);
  ops.push_back(make_op(QOP_READ, 17, ONES, 0));
  ops.push_back(make_op(QOP_READ, 18, ONES, 1));
  ops.push_back(end_op());
  expect_command(ops);
  run_command(ops);
endtask

task automatic test_reset();
  queue_op_t ops[$];
  set_widths(20, 6, 8, 3);
  load_model();

  // Program pulse, one-cycle reset, a command in the first cycle after it
  ops.push_back(make_op(QOP_PROGRAM, 60, sparse_word(), 0));
  ops.push_back(end_op());
  stage_ops = ops;
  cmd_req++;
  for (int i = 0; i < 200 && !(seq_pins.prog && prog_q); i++) @(posedge clk);
  wait_cycles(4);
  reset_then_read(1);

  // Erase pulse, long reset
  ops.delete();
  ops.push_back(make_op(QOP_ERASE, 2 * SECTOR_WORDS, ONES, 0));
  ops.push_back(end_op());
  stage_ops = ops;
  cmd_req++;
  for (int i = 0; i < 200 && !(seq_pins.erase && erase_q); i++) @(posedge clk);
  wait_cycles(7);
  reset_then_read(5);

  // Suspended erase held by the arbiter
  arb_keep_max = 30;
  arb_pulse_req++;
  stage_ops = ops;
  cmd_req++;
  for (int i = 0; i < 2000 && !(yield && seq_pins.erase && seq_pins.suspend && arb_read); i++)
    @(posedge clk);
  check_that(seq_pins.erase && seq_pins.suspend, "erase was not parked");
  reset_then_read(1);

  // Reset inside the recovery time of a suspend
  wait_cycles(100);
  arb_keep_max = 2;
  arb_pulse_req++;
  stage_ops = ops;
  cmd_req++;
  for (int i = 0; i < 2000 && !(seq_pins.suspend && !suspend_q); i++) @(posedge clk);
  check_that(seq_pins.erase && seq_pins.suspend && model_busy, "suspend did not rise");
  reset_then_read(2);
  wait_cycles(10);
  compare_results();
endtask

// -----------------------------------------------------------------------------
// Event sweeps
// -----------------------------------------------------------------------------
// Each sweep runs its command once without the event and takes the cycle of a
// reference point from the start pulse. The command is then run again with the
// event placed at every cycle of a range around that point, so the range moves
// with any change in the sequencer's timing.
localparam int SWEEP_BEFORE = 6;
localparam int SWEEP_AFTER = 3;

longint start_stamp = -1;
longint release_stamp = -1;
longint functional_read_stamp = -1;
int     resume_wait_aborts = 0;

always @(posedge clk) begin
  if (rst_n && start) start_stamp = cycle;
  if (rst_n && preempt_q && !preempt) release_stamp = cycle;
  if (rst_n && read_start && yield) functional_read_stamp = cycle;
  // A released mass erase that has not resumed yet
  if (rst_n && abort && seq_pins.erase && seq_pins.erase_mass && seq_pins.suspend && !yield &&
      !preempt)
    resume_wait_aborts++;
end

// Fresh model and empty scoreboards, so that each round is compared alone
task automatic sweep_round_begin();
  wait_cycles(2 * WATCHDOG_LIMIT);
  load_model();
  exp_res.delete();
  exp_trace.delete();
  got_res.delete();
  got_res_cycle.delete();
  got_trace.delete();
  pulse_open     = 1'b0;
  preempt_raises = 0;
  arb_directed   = -1;
endtask

// Starts a command and returns the cycle of its start pulse. A preempt can
// be placed from SWEEP_BEFORE cycles ahead of that pulse (preempt_lead), and
// the task returns in the cycle before it.
localparam longint NO_PREEMPT = -1000;

task automatic launch(queue_op_t ops[$], longint preempt_lead, output longint stamp);
  @(negedge clk);
  stamp = cycle + 1 + SWEEP_BEFORE;
  if (preempt_lead != NO_PREEMPT) begin
    arb_directed = stamp + preempt_lead;
    check_that(arb_directed > cycle, "preempt placed in the past");
  end
  repeat (SWEEP_BEFORE) @(negedge clk);
  stage_ops = ops;
  cmd_req++;
endtask

task automatic wait_end(longint stamp);
  for (int i = 0; i < 5000 && !(got_res.size() > 0 && got_res[$].kind == RES_END); i++)
    @(negedge clk);
  check_that(start_stamp == stamp, "start pulse out of place");
  check_that(got_res.size() > 0 && got_res[$].kind == RES_END, "command did not end");
endtask

// Abort high for exactly the cycle given
task automatic abort_at(longint when);
  check_that(cycle < when, "abort placed in the past");
  while (cycle < when) @(negedge clk);
  abort <= 1'b1;
  @(negedge clk);
  abort <= 1'b0;
endtask

// Aborts can be placed from the cycle after the start pulse
function automatic int first_abort_offset(longint lead);
  return (lead - SWEEP_BEFORE >= 1) ? -SWEEP_BEFORE : 1 - int'(lead);
endfunction

// -----------------------------------------------------------------------------
// Preempt over the start of an erase pulse
// -----------------------------------------------------------------------------
// A preempt first seen in the cycle in which the sequencer raises erase holds
// the pulse off, and the pulse must start whole once the port lets go. Over
// the sweep the target pulse is first held off whole, then split. The last
// offset with a whole pulse is that cycle, so the change must lie inside the
// range.
typedef enum int {
  PULSE_HELD,
  PULSE_SPLIT,
  PULSE_AHEAD
} pulse_case_e;

task automatic test_sweep_preempt_erase_start();
  queue_op_t   ops[$];
  longint      stamp;
  longint      lead[$];
  int          base;
  int          seen;
  int          last_held;
  trace_t      pulse;
  pulse_case_e outcome;
  pulse_case_e previous;
  set_widths(6, 4, 5, 1);
  set_max(8, 8, 4);
  arb_keep_max = 1;
  base = 2 * SECTOR_WORDS;
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  cfg_erase_need[base+6] = 2;
  ops.push_back(make_op(QOP_ERASE, base, ONES, 0));
  ops.push_back(end_op());

  // Erase pulse starts of a run without preempt
  sweep_round_begin();
  expect_command(ops);
  launch(ops, NO_PREEMPT, stamp);
  wait_end(stamp);
  finish_checks();
  foreach (got_trace[i])
    if (got_trace[i].kind == TR_ERASE) lead.push_back(got_trace[i].start - stamp);
  check_that(lead.size() == 2,
             $sformatf("%0d erase pulses without preempt, expected 2", lead.size()));

  foreach (lead[p]) begin
    previous = PULSE_HELD;
    for (int offset = -SWEEP_BEFORE; offset <= SWEEP_AFTER; offset++) begin
      sweep_round_begin();
      expect_command(ops);
      launch(ops, lead[p] - 1 + offset, stamp);
      wait_end(stamp);
      finish_checks();
      seen = 0;
      foreach (got_trace[i]) begin
        if (got_trace[i].kind == TR_ERASE) begin
          if (seen == p) pulse = got_trace[i];
          seen++;
        end
      end
      check_that(preempt_raises == 1, "preempt not raised");
      if (pulse.segments == 2) outcome = PULSE_SPLIT;
      else if (functional_read_stamp < pulse.start) outcome = PULSE_HELD;
      else outcome = PULSE_AHEAD;
      check_that(outcome >= previous, $sformatf("pulse %0d: case %0d after case %0d at offset %0d",
                                                 p, outcome, previous, offset));
      if (offset == -SWEEP_BEFORE)
        check_that(outcome == PULSE_HELD, $sformatf("pulse %0d not held off at offset %0d", p,
                                                     offset));
      if (outcome == PULSE_HELD) last_held = offset;
      previous = outcome;
    end
    check_that(previous == PULSE_SPLIT, $sformatf("pulse %0d never split by the sweep", p));
    $display("  erase pulse %0d: rises %0d cycles after the start pulse, whole up to offset %0d", p,
             lead[p], last_held);
  end
endtask

// -----------------------------------------------------------------------------
// Abort over the resume of a suspended mass erase
// -----------------------------------------------------------------------------
// The erase waits to resume with the grant returned, for one cycle, or for
// as long as busy stays high after the release. An abort in that wait must
// lower erase and mass erase together and end the command ABORTED.
task automatic test_sweep_abort_resume();
  queue_op_t ops[$];
  longint    stamp;
  longint    lead;
  int        stretches[3] = '{0, 2, 5};
  int        last;
  int        hits;
  int        suspended;
  set_widths(6, 4, 5, 3);
  set_max(8, 8, 4);
  arb_keep_max      = 1;
  after_abort_watch = 1'b1;
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  cfg_erase_need[70] = 2;
  ops.push_back(make_op(QOP_ERASE, 0, ONES, 0, 1'b1));
  ops.push_back(end_op());

  foreach (stretches[s]) begin
    cfg_release_busy = stretches[s];

    // Release cycle of a run without abort
    sweep_round_begin();
    expect_command(ops);
    arb_pulse_req++;
    suspended = suspends;
    launch(ops, NO_PREEMPT, stamp);
    wait_end(stamp);
    finish_checks();
    check_that(suspends > suspended && release_stamp > stamp, "mass erase not suspended");
    lead = release_stamp - stamp;

    // An abort that meets the functional read delays it (see the abort latency test)
    hits = resume_wait_aborts;
    check_latency = 1'b0;
    last = stretches[s] + SWEEP_AFTER;
    for (int offset = first_abort_offset(lead); offset <= last; offset++) begin
      sweep_round_begin();
      expect_command(ops);
      arb_pulse_req++;
      launch(ops, NO_PREEMPT, stamp);
      abort_at(stamp + lead + offset);
      wait_end(stamp);
      wait_cycles(3);
      check_aborted(0);
    end
    check_latency = 1'b1;
    hits = resume_wait_aborts - hits;
    $display("  busy %0d cycles after the release: %0d aborts met the resume wait",
             stretches[s], hits);
    check_that(hits > 0, $sformatf("no abort met the resume wait, busy %0d after the release",
                                   stretches[s]));
  end
  cfg_release_busy  = 0;
  after_abort_watch = 1'b0;
endtask

// -----------------------------------------------------------------------------
// Abort over the end op
// -----------------------------------------------------------------------------
// The command waits three quarters of the watchdog limit before its read, and
// busy stays high for half the limit after an abort. Only an abort in the
// cycle of the end op ends the command ABORTED with the read record present.
// No offset may time out, because each wait is shorter than the limit.
task automatic test_sweep_abort_end();
  queue_op_t ops[$];
  longint    stamp;
  longint    lead;
  int        early;
  int        late;
  int        after;
  set_widths(4, 3, 2, 1);
  cfg_start_busy = WATCHDOG_LIMIT * 3 / 4;
  cfg_abort_busy = WATCHDOG_LIMIT / 2;
  ops.push_back(make_op(QOP_READ, 17, ONES, 0));
  ops.push_back(end_op());

  // Cycle of the end record of a run without abort
  sweep_round_begin();
  expect_command(ops);
  launch(ops, NO_PREEMPT, stamp);
  wait_end(stamp);
  finish_checks();
  lead = got_res_cycle[$] - 1 - stamp;

  early = 0;
  late  = 0;
  after = 0;
  for (int offset = first_abort_offset(lead); offset <= SWEEP_AFTER; offset++) begin
    sweep_round_begin();
    expect_command(ops);
    launch(ops, NO_PREEMPT, stamp);
    abort_at(stamp + lead + offset);
    wait_end(stamp);
    wait_cycles(WATCHDOG_LIMIT);
    check_that(!any_timeout(0), $sformatf("timeout after an abort at offset %0d", offset));
    if (got_res[$].end_code == END_ABORTED) begin
      check_aborted(0);
      if (got_res.size() == exp_res.size()) late++;
      else early++;
    end else begin
      compare_results();
      after++;
    end
  end
  $display("  aborts: %0d before the end op, %0d on it, %0d after the end", early, late, after);
  check_that(early > 0 && late > 0 && after > 0, "the sweep does not span the end op");
  cfg_start_busy = 0;
  cfg_abort_busy = 0;
endtask

// -----------------------------------------------------------------------------
// Functional read latency with an abort close to its preempt
// -----------------------------------------------------------------------------
// The preempt meets the third cycle of a pulse and the abort is stepped from
// the cycle before the preempt to three cycles after it. The functional read
// keeps its latency bound at every offset.
longint preempt_stamp = -1;

always @(posedge clk) if (rst_n && preempt && !preempt_q) preempt_stamp = cycle;

task automatic test_abort_preempt_latency();
  queue_op_t ops[$];
  queue_op_t program_ops[$];
  queue_op_t erase_ops[$];
  longint    stamp;
  longint    lead;
  set_widths(8, 4, 5, 3);
  set_max(8, 8, 4);
  arb_keep_max = 1;
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  program_ops.push_back(make_op(QOP_PROGRAM, 44, sparse_word(), 0));
  program_ops.push_back(end_op());
  erase_ops.push_back(make_op(QOP_ERASE, SECTOR_WORDS, ONES, 0));
  erase_ops.push_back(end_op());

  for (int kind = 0; kind < 2; kind++) begin
    ops = (kind == 0) ? program_ops : erase_ops;

    // Preempt cycle of a run without abort
    sweep_round_begin();
    expect_command(ops);
    arb_pulse_req++;
    launch(ops, NO_PREEMPT, stamp);
    wait_end(stamp);
    finish_checks();
    check_that(preempt_stamp > stamp, "no preempt during the pulse");
    lead = preempt_stamp - stamp;

    for (int offset = -1; offset <= 3; offset++) begin
      $display("  %s pulse, abort %0d cycles after the preempt", (kind == 0) ? "program" : "erase",
               offset);
      sweep_round_begin();
      expect_command(ops);
      arb_pulse_req++;
      launch(ops, NO_PREEMPT, stamp);
      abort_at(stamp + lead + offset);
      wait_end(stamp);
      wait_cycles(3);
      check_aborted(0);
      check_that(arb_reads > 0, "functional read not served");
    end
    $display("  %s pulse: aborts from one cycle before the preempt to three after, worst wait %0d",
             (kind == 0) ? "program" : "erase", arb_worst);
  end
endtask

// -----------------------------------------------------------------------------
// Aborts meeting a waiting functional read
// -----------------------------------------------------------------------------
// A preempt in the first cycles of a test read waits for that read to end. An
// abort in its last cycles ends the command, and the wait must stay within
// the bound of the specification.
task automatic test_abort_read_preempt_latency();
  queue_op_t ops[$];
  longint    stamp;
  longint    lead;
  int        reads_before;
  arb_keep_max = 1;
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  for (int i = 0; i < 4; i++) ops.push_back(make_op(QOP_READ, 16 + i, cfg_content[16+i], i));
  ops.push_back(end_op());

  // Start of the second read in a run without preempt
  sweep_round_begin();
  expect_command(ops);
  launch(ops, NO_PREEMPT, stamp);
  wait_end(stamp);
  finish_checks();
  check_that(count_kind(TR_READ, 0) == 4, "test reads missing in the run without preempt");
  lead = got_trace[1].start - stamp;

  for (int rise = 0; rise < T_ACC; rise++) begin
    for (int offset = rise; offset <= T_ACC; offset++) begin
      $display("  preempt in read cycle %0d, abort in read cycle %0d", rise, offset);
      sweep_round_begin();
      expect_command(ops);
      reads_before = arb_reads;
      launch(ops, lead + rise, stamp);
      abort_at(stamp + lead + offset);
      wait_end(stamp);
      wait_cycles(2 * T_ACC + 4);
      check_aborted(0);
      check_that(arb_reads > reads_before, "functional read not served");
    end
  end
  $display("  worst wait %0d cycles, limit %0d", arb_worst, READ_LATENCY);
endtask

// A functional read served on a suspended erase, an abort around the cycle
// in which the port lets go, and a new preempt one or two cycles later. The
// abort lowers the parked erase, and the new read waits for that recovery.
task automatic test_abort_release_latency();
  queue_op_t ops[$];
  longint    stamp;
  longint    lead;
  int        reads_before;
  set_widths(6, 4, 5, 1);
  set_max(8, 8, 4);
  arb_keep_max = 1;
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  ops.push_back(make_op(QOP_ERASE, SECTOR_WORDS, ONES, 0));
  ops.push_back(end_op());

  // Release of the functional read in a run without abort
  sweep_round_begin();
  expect_command(ops);
  arb_pulse_req++;
  launch(ops, NO_PREEMPT, stamp);
  wait_end(stamp);
  finish_checks();
  check_that(release_stamp > stamp, "no functional read during the erase pulse");
  lead = release_stamp - stamp;

  for (int offset = -1; offset <= 1; offset++) begin
    for (int gap = 1; gap <= 2; gap++) begin
      $display("  abort at release offset %0d, new preempt at release + %0d", offset, gap);
      sweep_round_begin();
      expect_command(ops);
      arb_pulse_req++;
      reads_before = arb_reads;
      launch(ops, NO_PREEMPT, stamp);
      arb_directed = stamp + lead + gap;
      abort_at(stamp + lead + offset);
      wait_end(stamp);
      wait_cycles(2 * T_ACC + 4);
      check_aborted(0);
      check_that(arb_reads == reads_before + 2, "functional reads not served");
    end
  end
  $display("  worst wait %0d cycles, limit %0d", arb_worst, READ_LATENCY);
endtask

// An abort in the cycle after a preempt has lowered a program pulse, then a
// reset of the sequencer alone, as a link reset of its wrapper, for two
// cycles. Run at T_HV 3, where the specification keeps the wait within
// max(T_ACC, T_HV + 1) with a link reset.
task automatic test_abort_pulse_link_reset();
  queue_op_t ops[$];
  longint    stamp;
  longint    seen;
  int        reads_before;
  set_widths(8, 4, 5, 1);
  set_max(8, 8, 4);
  arb_keep_max = 1;
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  ops.push_back(make_op(QOP_PROGRAM, 40, sparse_word(), 0));
  ops.push_back(end_op());

  for (int abort_offset = 1; abort_offset <= 2; abort_offset++) begin
    for (int reset_offset = abort_offset; reset_offset <= abort_offset + 2; reset_offset++) begin
      $display("  abort at preempt + %0d, link reset from preempt + %0d", abort_offset,
               reset_offset);
      sweep_round_begin();
      reads_before = arb_reads;
      seen = preempt_stamp;
      arb_pulse_req++;
      launch(ops, NO_PREEMPT, stamp);
      while (preempt_stamp == seen) @(negedge clk);

      // Driven for the cycle of each negedge, from the one after the preempt
      for (int k = 1; k <= reset_offset + 2; k++) begin
        abort      <= (k == abort_offset);
        link_rst_n <= !(k >= reset_offset && k < reset_offset + 2);
        @(negedge clk);
      end
      abort      <= 1'b0;
      link_rst_n <= 1'b1;

      wait_cycles(4 * T_HV + 2 * T_ACC + 8);
      check_that(arb_reads == reads_before + 1, "functional read not served");
      check_that(!(seq_pins.read || seq_pins.prog || seq_pins.erase || seq_pins.erase_mass ||
                   seq_pins.suspend), "pins active after the link reset");
    end
  end
  $display("  worst wait %0d cycles, limit %0d", arb_worst, READ_LATENCY);
endtask

// A reset of the sequencer alone, as a link reset of its wrapper, that starts
// one to three cycles after a preempt has lowered a program pulse and lasts
// two to five cycles. A reset that outlasts the recovery must not hold the
// functional read past the bound.
task automatic test_pulse_long_link_reset();
  queue_op_t ops[$];
  longint    stamp;
  longint    seen;
  int        reads_before;
  set_widths(8, 4, 5, 1);
  set_max(8, 8, 4);
  arb_keep_max = 1;
  for (int w = 0; w < words; w++) cfg_content[w] = random_word();
  ops.push_back(make_op(QOP_PROGRAM, 40, sparse_word(), 0));
  ops.push_back(end_op());

  for (int length = 2; length <= 5; length++) begin
    for (int reset_offset = 1; reset_offset <= 3; reset_offset++) begin
      $display("  link reset of %0d cycles from preempt + %0d", length, reset_offset);
      sweep_round_begin();
      reads_before = arb_reads;
      seen = preempt_stamp;
      arb_pulse_req++;
      launch(ops, NO_PREEMPT, stamp);
      while (preempt_stamp == seen) @(negedge clk);

      // Driven for the cycle of each negedge, from the one after the preempt
      for (int k = 1; k < reset_offset + length; k++) begin
        link_rst_n <= !(k >= reset_offset);
        @(negedge clk);
      end
      link_rst_n <= 1'b1;

      wait_cycles(4 * T_HV + 2 * T_ACC + 8);
      check_that(arb_reads == reads_before + 1, "functional read not served");
      check_that(!(seq_pins.read || seq_pins.prog || seq_pins.erase || seq_pins.erase_mass ||
                   seq_pins.suspend), "pins active after the link reset");
    end
  end
  $display("  worst wait %0d cycles, limit %0d", arb_worst, READ_LATENCY);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_test(string name);
  case (name)
    "read_back_to_back":         test_read_back_to_back();
    "program_single":            test_program_single();
    "program_multi":             test_program_multi();
    "program_exhaust":           test_program_exhaust();
    "erase_resume":              test_erase_resume();
    "erase_exhaust":             test_erase_exhaust();
    "over_erase":                test_over_erase();
    "mass_erase":                test_mass_erase();
    "sweep_edges":               test_sweep_edges();
    "watchdog":                  test_watchdog();
    "abort":                     test_abort();
    "abort_random":              test_abort_random();
    "abort_mass_erase":          test_abort_mass_erase();
    "watchdog_restart":          test_watchdog_restart();
    "halt":                      test_halt();
    "preempt_random":            test_preempt_random();
    "preempt_last":              test_preempt_last();
    "reset":                     test_reset();
    "sweep_preempt_erase_start": test_sweep_preempt_erase_start();
    "sweep_abort_resume":        test_sweep_abort_resume();
    "sweep_abort_end":           test_sweep_abort_end();
    "abort_preempt_latency":     test_abort_preempt_latency();
    "abort_read_preempt_latency": test_abort_read_preempt_latency();
    "abort_release_latency":     test_abort_release_latency();
    "abort_pulse_link_reset":    test_abort_pulse_link_reset();
    "pulse_long_link_reset":     test_pulse_long_link_reset();
    default:                     fail($sformatf("unknown test %s", name));
  endcase
endtask
