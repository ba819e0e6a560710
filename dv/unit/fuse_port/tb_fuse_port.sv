// =============================================================================
// tb_fuse_port.sv: fuse sequencer with the eFuse macro model
// =============================================================================

module tb_fuse_port
  import zmb_repair_pkg::*;
  import zmb_efuse_pkg::*;
#(
    parameter int T_FUSE_ACC = 4,
    parameter int MIN_TIMES  = 4
);

  // ---------------------------------------------------------------------------
  // Sizes and timing
  // ---------------------------------------------------------------------------
  // 200 fuses leave the last word partly outside the array
  localparam int FUSE_BITS = 200;
  localparam int WORDS = (FUSE_BITS + FUSE_WORD_W - 1) / FUSE_WORD_W;
  localparam int WATCHDOG_LIMIT = 40;
  localparam int T_FUSE_REC = 3;
  localparam longint CYCLE_LIMIT = 200000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       req_valid = 1'b0;
  logic       req_ready;
  fuse_op_e   req_op = FUSE_READ;
  fuse_addr_t req_addr = '0;
  logic       req_margin = 1'b0;
  logic       done;
  fuse_word_t rdata;
  logic       timeout;
  width_t     pulse_width = width_t'(MIN_TIMES);
  width_t     prog_setup = width_t'(MIN_TIMES);
  width_t     prog_hold = width_t'(MIN_TIMES);
  logic       prog_on;
  fuse_addr_t fuse_addr;
  logic       fuse_read;
  logic       fuse_margin;
  fuse_word_t fuse_rdata;
  logic       fuse_prog_en;
  logic       fuse_pulse;
  logic       fuse_busy;
  longint     cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  zmb_fuse_sequencer #(
      .FUSE_BITS     (FUSE_BITS),
      .T_FUSE_ACC    (T_FUSE_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_req_valid   (req_valid),
      .o_req_ready   (req_ready),
      .i_req_op      (req_op),
      .i_req_addr    (req_addr),
      .i_req_margin  (req_margin),
      .o_done        (done),
      .o_rdata       (rdata),
      .o_timeout     (timeout),
      .i_pulse_width (pulse_width),
      .i_prog_setup  (prog_setup),
      .i_prog_hold   (prog_hold),
      .o_prog_on     (prog_on),
      .o_fuse_addr   (fuse_addr),
      .o_fuse_read   (fuse_read),
      .o_fuse_margin (fuse_margin),
      .i_fuse_rdata  (fuse_rdata),
      .o_fuse_prog_en(fuse_prog_en),
      .o_fuse_pulse  (fuse_pulse),
      .i_fuse_busy   (fuse_busy)
  );

  zmb_efuse_model #(
      .FUSE_BITS  (FUSE_BITS),
      .T_FUSE_ACC (T_FUSE_ACC),
      .T_FUSE_REC (T_FUSE_REC),
      .T_SETUP_MIN(MIN_TIMES),
      .T_HOLD_MIN (MIN_TIMES),
      .PULSE_MIN  (MIN_TIMES)
  ) u_efuse (
      .i_clk    (clk),
      .i_addr   (fuse_addr),
      .i_read   (fuse_read),
      .i_margin (fuse_margin),
      .o_rdata  (fuse_rdata),
      .i_prog_en(fuse_prog_en),
      .i_pulse  (fuse_pulse),
      .o_busy   (fuse_busy)
  );

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  int checks = 0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  task automatic check_that(logic ok, string reason);
    checks++;
    if (ok !== 1'b1) fail(reason);
  endtask

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) fail("cycle watchdog");
  end

  function automatic int eff(width_t value);
    return (value == '0) ? 1 : int'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Expected fuses
  // ---------------------------------------------------------------------------
  // Written from the fault rules of the fuse port, apart from the model
  bit exp_normal [FUSE_BITS];
  bit exp_margin [FUSE_BITS];
  bit exp_unknown[FUSE_BITS];

  function automatic fuse_word_t expected_word(int addr, bit margin);
    fuse_word_t word = '0;
    int first = addr & ~(FUSE_WORD_W - 1);
    for (int bit_index = 0; bit_index < FUSE_WORD_W; bit_index++) begin
      if (first + bit_index < FUSE_BITS)
        word[bit_index] = margin ? exp_margin[first+bit_index] : exp_normal[first+bit_index];
    end
    return word;
  endfunction

  function automatic fuse_word_t unknown_mask(int addr, bit margin);
    fuse_word_t mask = '0;
    int first = addr & ~(FUSE_WORD_W - 1);
    for (int bit_index = 0; bit_index < FUSE_WORD_W; bit_index++) begin
      if (first + bit_index < FUSE_BITS && !margin) mask[bit_index] = exp_unknown[first+bit_index];
    end
    return mask;
  endfunction

  task automatic preload_random(int percent);
    for (int fuse = 0; fuse < FUSE_BITS; fuse++) begin
      bit value = ($urandom_range(99) < percent);
      u_efuse.preload(fuse, value);
      exp_normal[fuse]  = value;
      exp_margin[fuse]  = value;
      exp_unknown[fuse] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  // Sampled in the middle of each cycle, where every pin is settled
  typedef struct {
    longint   cycle;
    fuse_op_e op;
    int       addr;
    bit       margin;
    bit       enable_on;
  } accept_t;

  typedef struct {
    longint     cycle;
    fuse_word_t rdata;
    bit         timeout;
  } done_t;

  accept_t accepts             [$];
  done_t   dones               [$];
  longint  strobes             [$];
  longint  pulse_starts        [$];
  longint  pulse_ends          [$];
  int      pulse_addrs         [$];
  longint  enable_rises        [$];
  longint  enable_falls        [$];
  logic    pulse_seen = 1'b0;
  logic    enable_seen = 1'b0;
  // Timing rules against the programmed widths, off around resets and timeouts
  bit      check_widths = 1'b1;

  always @(negedge clk) begin
    if (rst_n && req_valid && req_ready)
      accepts.push_back('{cycle, req_op, int'(req_addr), req_margin, prog_on});
    if (done) dones.push_back('{cycle, rdata, timeout});
    if (fuse_read) strobes.push_back(cycle);

    if (fuse_pulse && !pulse_seen) begin
      pulse_starts.push_back(cycle);
      pulse_addrs.push_back(int'(fuse_addr));
      if (check_widths && enable_rises.size() > 0)
        check_that(cycle - enable_rises[$] >= eff(prog_setup), "pulse inside the setup time");
    end
    if (!fuse_pulse && pulse_seen) begin
      pulse_ends.push_back(cycle - 1);
      if (check_widths)
        check_that(cycle - pulse_starts[$] == eff(pulse_width), "pulse width not as programmed");
    end
    if (fuse_prog_en && !enable_seen) enable_rises.push_back(cycle);
    if (!fuse_prog_en && enable_seen) begin
      enable_falls.push_back(cycle);
      if (check_widths && pulse_ends.size() > 0 && pulse_ends[$] > enable_rises[$])
        check_that(cycle - pulse_ends[$] - 1 >= eff(prog_hold), "enable fell inside the hold time");
    end
    pulse_seen  = fuse_pulse;
    enable_seen = fuse_prog_en;

    if (fuse_pulse && !fuse_prog_en) fail("pulse without the program enable");
    if (!rst_n && (fuse_pulse || fuse_prog_en || fuse_read)) fail("fuse strobe during reset");
    if (done && !req_ready) fail("o_done without o_req_ready");
    if (timeout && !done) fail("o_timeout without o_done");
    if (rst_n && (fuse_read || fuse_pulse) && int'(fuse_addr) >= FUSE_BITS)
      fail("fuse address not below FUSE_BITS");
  end

  function automatic void clear_records();
    accepts.delete();
    dones.delete();
    strobes.delete();
    pulse_starts.delete();
    pulse_ends.delete();
    pulse_addrs.delete();
    enable_rises.delete();
    enable_falls.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Request driver
  // ---------------------------------------------------------------------------
  class fuse_request;
    rand fuse_op_e    op;
    rand int unsigned addr;
    rand bit          margin;
    rand int unsigned gap;

    constraint c_op {
      op dist {
        FUSE_READ     := 6,
        FUSE_PULSE    := 3,
        FUSE_PROG_OFF := 1
      };
    }
    constraint c_addr {addr < FUSE_BITS;}
    constraint c_gap {
      gap dist {
        0        := 6,
        [1 :  4] := 3,
        [5 : 20] := 1
      };
    }
  endclass

  fuse_request pending         [$];
  int          idle_cycles = 0;

  // Taken in the middle of the cycle, replaced after the edge that takes it
  initial begin
    bit taken;
    forever begin
      @(negedge clk);
      taken = rst_n && req_valid && req_ready;
      @(posedge clk);
      if (taken) begin
        void'(pending.pop_front());
        idle_cycles = 0;
      end
      if (pending.size() > 0 && idle_cycles >= int'(pending[0].gap)) begin
        req_valid  <= 1'b1;
        req_op     <= pending[0].op;
        req_addr   <= fuse_addr_t'(pending[0].addr);
        req_margin <= pending[0].margin;
      end else begin
        req_valid <= 1'b0;
        if (pending.size() > 0) idle_cycles++;
      end
    end
  end

  task automatic send(fuse_op_e op, int addr, bit margin = 1'b0, int gap = 0);
    fuse_request request = new();
    request.op     = op;
    request.addr   = addr;
    request.margin = margin;
    request.gap    = gap;
    pending.push_back(request);
  endtask

  // After the monitor has taken this cycle
  task automatic sample ();
    @(negedge clk);
    #1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Every sent request has ended
  task automatic drain();
    do sample (); while (pending.size() > 0 || req_valid || dones.size() < accepts.size());
  endtask

  task automatic reset_for(int count);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(count);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Checks on the records
  // ---------------------------------------------------------------------------
  // Request k ended with done k, since one runs at a time
  task automatic check_reads(int first);
    for (int index = first; index < accepts.size(); index++) begin
      accept_t    request = accepts[index];
      fuse_word_t mask;
      fuse_word_t word;
      string      what;
      if (request.op != FUSE_READ) continue;
      mask = unknown_mask(request.addr, request.margin);
      word = expected_word(request.addr, request.margin);
      check_that(!dones[index].timeout, "read timed out");
      check_that(!$isunknown(dones[index].rdata), "read data X, sampled before it was valid");
      what = $sformatf(
          "read of fuse %0d margin %0b: 0x%08h, expected 0x%08h",
          request.addr,
          request.margin,
          dones[index].rdata,
          word
      );
      check_that((dones[index].rdata & ~mask) == (word & ~mask), what);
    end
  endtask

  task automatic check_model_clean();
    check_that(u_efuse.errors == 0, $sformatf(
               "%0d protocol errors in the macro model", u_efuse.errors));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Reads back to back, one word every T_FUSE_ACC + 1 cycles
  task automatic test_read_back_to_back();
    longint period_max = 0;
    longint period_min = 1 << 30;
    preload_random(40);
    // flaky fuses read 0 at margin and at random otherwise
    for (int index = 0; index < 12; index++) begin
      int fuse = $urandom_range(FUSE_BITS - 1);
      u_efuse.inject(fuse, FLAKY);
      exp_normal[fuse]  = 1'b0;
      exp_margin[fuse]  = 1'b0;
      exp_unknown[fuse] = 1'b1;
    end
    for (int index = 0; index < 60; index++)
      send(FUSE_READ, $urandom_range(FUSE_BITS - 1), 1'($urandom()));
    drain();
    check_reads(0);
    for (int index = 0; index < accepts.size(); index++) begin
      check_that(strobes[index] == accepts[index].cycle + 1,
                 "strobe not in the cycle after the accept");
      check_that(dones[index].cycle == strobes[index] + T_FUSE_ACC, "o_done not in the data cycle");
      if (index > 0) begin
        longint period = strobes[index] - strobes[index-1];
        if (period > period_max) period_max = period;
        if (period < period_min) period_min = period;
      end
    end
    check_that(period_min == T_FUSE_ACC + 1, "reads closer than T_FUSE_ACC + 1 cycles");
    $display("TARGET fuse_read_period_t_acc_%0d value=%0d limit=%0d %s", T_FUSE_ACC, period_max,
             T_FUSE_ACC + 1, (period_max <= T_FUSE_ACC + 1) ? "PASS" : "FAIL");
    check_that(period_max == T_FUSE_ACC + 1, "read period above T_FUSE_ACC + 1");
  endtask

  // Normal and margin reads of every fault kind after pulses
  task automatic test_read_margin();
    int base = 64;
    for (int fuse = 0; fuse < FUSE_BITS; fuse++) begin
      exp_normal[fuse]  = 1'b0;
      exp_margin[fuse]  = 1'b0;
      exp_unknown[fuse] = 1'b0;
    end
    u_efuse.inject(base + 0, MARGIN_WEAK, 3);
    u_efuse.inject(base + 1, WEAK, 2);
    u_efuse.inject(base + 2, UNBLOWABLE);
    u_efuse.inject(base + 3, PRE_BLOWN);
    u_efuse.inject(base + 5, FLAKY);
    u_efuse.preload(base + 6, 1'b1);
    exp_normal[base+3]  = 1'b1;
    exp_margin[base+3]  = 1'b1;
    exp_unknown[base+5] = 1'b1;
    exp_normal[base+6]  = 1'b1;
    exp_margin[base+6]  = 1'b1;

    // one pulse each
    for (int offset = 0; offset < 5; offset++) send(FUSE_PULSE, base + offset);
    send(FUSE_PROG_OFF, 0);
    exp_normal[base+0] = 1'b1;
    exp_normal[base+4] = 1'b1;
    exp_margin[base+4] = 1'b1;
    send(FUSE_READ, base, 1'b0);
    send(FUSE_READ, base, 1'b1);
    drain();
    check_reads(0);

    // the weak fuses reach their pulse counts
    send(FUSE_PULSE, base + 0);
    send(FUSE_PULSE, base + 1);
    send(FUSE_READ, base, 1'b1);
    exp_normal[base+1] = 1'b1;
    exp_margin[base+1] = 1'b1;
    drain();
    check_reads(8);
    send(FUSE_PULSE, base + 0);
    send(FUSE_PROG_OFF, 0);
    send(FUSE_READ, base, 1'b0);
    send(FUSE_READ, base + 31, 1'b1);
    exp_margin[base+0] = 1'b1;
    drain();
    check_reads(11);
    check_that(u_efuse.pulse_count(base + 0) == 3, "pulse count of the margin-weak fuse");
    check_that(u_efuse.pulse_count(base + 1) == 2, "pulse count of the weak fuse");
    check_that(u_efuse.total_pulses() == 8, "total pulses");
  endtask

  // Setup, width, recovery and hold counted exactly
  task automatic test_pulse_timing();
    int fuses[$];
    int setup;
    int width;
    int hold;
    longint fall;
    for (int round = 0; round < 6; round++) begin
      clear_records();
      prog_setup  = width_t'($urandom_range(MIN_TIMES + 12, MIN_TIMES));
      pulse_width = width_t'($urandom_range(MIN_TIMES + 12, MIN_TIMES));
      prog_hold   = width_t'($urandom_range(MIN_TIMES + 12, MIN_TIMES));
      setup       = eff(prog_setup);
      width       = eff(pulse_width);
      hold        = eff(prog_hold);
      fuses.delete();
      for (int index = 0; index < 3; index++) fuses.push_back($urandom_range(FUSE_BITS - 1));
      foreach (fuses[index]) send(FUSE_PULSE, fuses[index]);
      send(FUSE_READ, fuses[0], 1'b1);
      send(FUSE_PROG_OFF, 0);
      send(FUSE_PROG_OFF, 0);
      drain();
      foreach (fuses[index]) begin
        exp_normal[fuses[index]] = 1'b1;
        exp_margin[fuses[index]] = 1'b1;
        check_that(pulse_addrs[index] == fuses[index], "pulse at the wrong fuse");
      end
      check_reads(0);

      // first pulse after the setup, later ones right after the last o_done
      check_that(enable_rises[0] == accepts[0].cycle + 1, "enable not raised after the accept");
      check_that(pulse_starts[0] == enable_rises[0] + setup,
                 "first pulse not right after the setup");
      for (int index = 0; index < 3; index++) begin
        check_that(pulse_ends[index] == pulse_starts[index] + width - 1, "pulse width");
        check_that(dones[index].cycle == pulse_ends[index] + T_FUSE_REC + 1,
                   "pulse o_done not in the first cycle after the recovery");
        if (index > 0)
          check_that(pulse_starts[index] == accepts[index].cycle + 1,
                     "pulse not right after the accept");
      end

      // enable falls with the o_done of the first PROG_OFF, the second ends at once
      check_that(enable_falls.size() == 1, "one enable fall");
      check_that(enable_falls[0] == dones[4].cycle, "PROG_OFF o_done not with the enable fall");
      fall = pulse_ends[2] + hold + 1;
      if (fall < accepts[4].cycle + 1) fall = accepts[4].cycle + 1;
      check_that(enable_falls[0] == fall, "enable fall not at the end of the hold");
      check_that(dones[5].cycle == accepts[5].cycle + 1, "PROG_OFF with the enable low");
      check_that(!dones[5].timeout && !dones[4].timeout, "PROG_OFF timed out");
    end

    // PROG_OFF long after the last pulse
    clear_records();
    send(FUSE_PULSE, 7);
    send(FUSE_PROG_OFF, 0, 1'b0, 40);
    drain();
    check_that(enable_falls[0] == accepts[1].cycle + 1, "late PROG_OFF not ended at once");
    check_that(dones[1].cycle == enable_falls[0], "late PROG_OFF o_done");
    check_that(u_efuse.aborts == 0, "program enable fell while busy");
  endtask

  // Widths of 0 act as 1
  task automatic test_zero_widths();
    pulse_width = '0;
    prog_setup  = '0;
    prog_hold   = '0;
    send(FUSE_PULSE, 11);
    send(FUSE_PULSE, 12);
    send(FUSE_PROG_OFF, 0);
    drain();
    check_that(pulse_starts[0] == enable_rises[0] + 1, "setup of 0 not one cycle");
    check_that(pulse_ends[0] == pulse_starts[0], "pulse of 0 not one cycle");
    check_that(enable_falls[0] == accepts[2].cycle + 1, "PROG_OFF after the recovery not at once");
    check_that(u_efuse.pulse_count(11) == 1 && u_efuse.pulse_count(12) == 1, "pulse counts");
  endtask

  // Busy stuck high in a read wait: timeout after exactly WATCHDOG_LIMIT cycles
  task automatic test_watchdog_read();
    preload_random(50);
    u_efuse.set_stuck_busy(1'b1);
    send(FUSE_READ, 96);
    drain();
    check_that(dones[0].timeout, "no timeout");
    check_that(dones[0].cycle == accepts[0].cycle + WATCHDOG_LIMIT, $sformatf(
               "timeout %0d cycles after the accept", dones[0].cycle - accepts[0].cycle));
    check_that(dones[0].rdata == '0, "read data with a timeout");
    check_that(strobes.size() == 0, "strobe while busy");

    // busy falls in the last cycle before the limit: no timeout
    clear_records();
    send(FUSE_READ, 96);
    while (accepts.size() == 0) sample ();
    wait_cycles(WATCHDOG_LIMIT - 1);
    #1 u_efuse.set_stuck_busy(1'b0);
    drain();
    check_that(!dones[0].timeout, "timeout although busy fell in time");
    check_that(strobes[0] == accepts[0].cycle + WATCHDOG_LIMIT, "strobe not right after busy fell");
    check_reads(0);

    // the port works after a timeout
    clear_records();
    u_efuse.set_stuck_busy(1'b1);
    send(FUSE_READ, 0);
    drain();
    u_efuse.set_stuck_busy(1'b0);
    send(FUSE_READ, 32);
    send(FUSE_READ, 64, 1'b1);
    drain();
    check_that(dones[0].timeout && !dones[1].timeout && !dones[2].timeout, "timeouts");
    accepts.delete(0);
    dones.delete(0);
    check_reads(0);
  endtask

  // Busy stuck in the recovery after a pulse and before a pulse
  task automatic test_watchdog_pulse();
    u_efuse.set_recovery(3 * WATCHDOG_LIMIT);
    send(FUSE_PULSE, 20);
    drain();
    check_that(dones[0].timeout, "no timeout in the recovery");
    check_that(dones[0].cycle == pulse_ends[0] + 1 + WATCHDOG_LIMIT, $sformatf(
               "recovery timeout %0d cycles after the pulse", dones[0].cycle - pulse_ends[0]));
    check_that(enable_falls.size() == 1 && enable_falls[0] == dones[0].cycle,
               "enable not low with the timeout");
    wait_cycles(2);
    check_that(u_efuse.aborts == 1, "enable fall in the recovery not seen as an abort");
    u_efuse.set_recovery(T_FUSE_REC);
    while (fuse_busy) sample ();

    // stuck before a pulse, with the enable already high
    clear_records();
    send(FUSE_PULSE, 21);
    drain();
    // The pulse's o_done comes from busy in the same cycle, so the knob is
    // set a cycle later, as a macro would change busy only at an edge
    sample ();
    u_efuse.set_stuck_busy(1'b1);
    send(FUSE_PULSE, 22);
    drain();
    check_that(!dones[0].timeout && dones[1].timeout, "no timeout before the pulse");
    check_that(dones[1].cycle == accepts[1].cycle + WATCHDOG_LIMIT, "pulse wait timeout");
    check_that(pulse_starts.size() == 1, "pulse while busy");
    check_that(enable_falls.size() == 1 && enable_falls[0] == dones[1].cycle,
               "enable after timeout");
    u_efuse.set_stuck_busy(1'b0);

    // busy stuck through the setup: the wait starts in its last cycle
    clear_records();
    u_efuse.set_stuck_busy(1'b1);
    send(FUSE_PULSE, 23);
    drain();
    check_that(dones[0].timeout && pulse_starts.size() == 0, "no timeout after the setup");
    check_that(dones[0].cycle == enable_rises[0] + eff(prog_setup) + WATCHDOG_LIMIT - 1,
               "timeout not counted from the end of the setup");
    u_efuse.set_stuck_busy(1'b0);

    // a new pulse raises the enable again with its setup
    clear_records();
    send(FUSE_PULSE, 22);
    send(FUSE_PROG_OFF, 0);
    drain();
    check_that(!dones[0].timeout && pulse_starts.size() == 1, "pulse after a timeout");
    check_that(pulse_starts[0] == enable_rises[0] + eff(prog_setup), "setup after a timeout");
    check_that(u_efuse.pulse_count(22) == 1 && u_efuse.pulse_count(20) == 1, "pulse counts");
  endtask

  // A block reset ends the pulse and the enable in its first cycle
  task automatic test_reset_pulse();
    pulse_width = width_t'(3 * MIN_TIMES);
    for (int cut = 0; cut < 3 * MIN_TIMES; cut += 2) begin
      int     fuse = 100 + cut;
      longint reset_cycle;
      clear_records();
      check_widths = 1'b0;
      send(FUSE_PULSE, fuse);
      while (pulse_starts.size() == 0) sample ();
      wait_cycles(cut);
      @(posedge clk);
      rst_n <= 1'b0;
      sample ();
      reset_cycle = cycle;
      check_that(!fuse_pulse && !fuse_prog_en, "pulse or enable high in the first reset cycle");
      check_that(pulse_ends[$] == reset_cycle - 1, "pulse not ended by the reset");
      check_that(enable_falls[$] == reset_cycle, "enable not ended by the reset");
      pending.delete();
      wait_cycles(2);
      rst_n <= 1'b1;
      sample ();
      check_that(u_efuse.last_pulse_cut, "cut pulse not seen by the model");
      check_that(u_efuse.pulse_count(fuse) == ((cut + 1 >= MIN_TIMES) ? 1 : 0),
                 "cut pulse counted wrong");
      exp_normal[fuse]  = (cut + 1 >= MIN_TIMES);
      exp_margin[fuse]  = exp_normal[fuse];
      exp_unknown[fuse] = 1'b0;
      accepts.delete();
      dones.delete();
      check_widths = 1'b1;
      send(FUSE_READ, fuse);
      send(FUSE_READ, fuse, 1'b1);
      drain();
      check_reads(0);
    end
    check_that(u_efuse.aborts == (3 * MIN_TIMES + 1) / 2, "aborts");
  endtask

  // A reset at every cycle of a read access, then reads at once
  task automatic test_reset_read();
    preload_random(50);
    for (int cut = 0; cut <= T_FUSE_ACC + 1; cut++) begin
      clear_records();
      send(FUSE_READ, 32);
      while (accepts.size() == 0) sample ();
      wait_cycles(cut);
      @(posedge clk);
      rst_n <= 1'b0;
      sample ();
      accepts.delete();
      dones.delete();
      // presented during the reset, so taken in the first ready cycle
      for (int index = 0; index < 4; index++)
      send(FUSE_READ, $urandom_range(FUSE_BITS - 1), 1'($urandom()));
      wait_cycles(2);
      rst_n <= 1'b1;
      drain();
      check_reads(0);
      for (int index = 1; index < strobes.size(); index++)
      check_that(strobes[index] - strobes[index-1] > T_FUSE_ACC, "read too soon after a reset");
    end
  endtask

  // Random requests against the expected fuses
  task automatic test_random();
    fuse_request request;
    for (int fuse = 0; fuse < FUSE_BITS; fuse++) begin
      exp_normal[fuse]  = 1'b0;
      exp_margin[fuse]  = 1'b0;
      exp_unknown[fuse] = 1'b0;
    end
    prog_setup  = width_t'($urandom_range(MIN_TIMES + 8, MIN_TIMES));
    pulse_width = width_t'($urandom_range(MIN_TIMES + 8, MIN_TIMES));
    prog_hold   = width_t'($urandom_range(MIN_TIMES + 8, MIN_TIMES));
    for (int batch = 0; batch < 20; batch++) begin
      int first = accepts.size();
      for (int index = 0; index < 20; index++) begin
        request = new();
        if (!request.randomize()) fail("randomize");
        pending.push_back(request);
      end
      drain();
      for (int index = first; index < accepts.size(); index++) begin
        accept_t request_seen = accepts[index];
        longint  took = dones[index].cycle - request_seen.cycle;
        check_that(!dones[index].timeout, "timeout without a stuck busy");
        case (request_seen.op)
          FUSE_READ: begin
            fuse_word_t word = expected_word(request_seen.addr, request_seen.margin);
            check_that(took == T_FUSE_ACC + 1, "read time");
            check_that(dones[index].rdata === word, "random read data");
          end
          FUSE_PULSE: begin
            int expected = eff(pulse_width) + T_FUSE_REC + 1;
            if (!request_seen.enable_on) expected += eff(prog_setup);
            check_that(took == expected, $sformatf(
                       "pulse took %0d cycles, expected %0d", took, expected));
            exp_normal[request_seen.addr] = 1'b1;
            exp_margin[request_seen.addr] = 1'b1;
          end
          default: begin
            check_that(took >= 1 && took <= eff(prog_hold) + 1, "PROG_OFF time");
          end
        endcase
      end
    end
    check_that(u_efuse.total_pulses() == pulse_starts.size(), "pulses counted by the model");
    for (int index = 0; index < pulse_addrs.size(); index++)
      check_that(u_efuse.pulse_log[index] == pulse_addrs[index], "pulse log");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "read_back_to_back";
    wait_cycles(3);
    rst_n <= 1'b1;
    sample ();
    while (!req_ready) sample ();

    case (test_name)
      "read_back_to_back": test_read_back_to_back();
      "read_margin":       test_read_margin();
      "pulse_timing":      test_pulse_timing();
      "zero_widths":       test_zero_widths();
      "watchdog_read":     test_watchdog_read();
      "watchdog_pulse":    test_watchdog_pulse();
      "reset_pulse":       test_reset_pulse();
      "reset_read":        test_reset_read();
      "random":            test_random();
      default:             fail($sformatf("unknown test %s", test_name));
    endcase

    wait_cycles(10);
    check_model_clean();
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
