// =============================================================================
// tb_func_arbiter.sv: functional arbiter against an AHB response model
// =============================================================================

module tb_func_arbiter
  import zmb_pkg::*;
  import tb_func_arbiter_pkg::*;
#(
    parameter int N_MACROS       = 3,
    parameter int SECTOR_BITS    = 2,
    parameter int ROW_BITS       = 3,
    parameter int COL_BITS       = 2,
    parameter int T_ACC          = 2,
    parameter int WATCHDOG_LIMIT = 40
);

  localparam int T_HV = 2;

  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int WORD_BITS = SECTOR_BITS + OFFSET_BITS;
  localparam addr_t WORD_MASK = addr_t'((1 << WORD_BITS) - 1);
  localparam int L_IDLE = T_ACC + 1;
  localparam int LATENCY_LIMIT = L_IDLE + 4;
  localparam int WATCHDOG_CYCLES = 400000;

  localparam logic [1:0] HTRANS_IDLE = 2'b00;
  localparam logic [1:0] HTRANS_NONSEQ = 2'b10;

  // ---------------------------------------------------------------------------
  // Clock, cycle count and resets
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  int                  cycle;
  logic                rst_n;
  logic                power_on_n;
  bit                  reset_low     [int];
  logic [N_MACROS-1:0] link_rst_n;
  logic [N_MACROS-1:0] link_reset_low[int];

  initial begin
    cycle      = 0;
    rst_n      = 1'b0;
    power_on_n = 1'b0;
    link_rst_n = '1;
  end

  // The cycle count is the index of the cycle that the edge starts
  always @(posedge clk) begin
    cycle      <= cycle + 1;
    rst_n      <= !reset_low.exists(cycle + 1);
    link_rst_n <= link_reset_low.exists(cycle + 1) ? ~link_reset_low[cycle+1] : '1;
    power_on_n <= cycle >= 1;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // DUT and environment
  // ---------------------------------------------------------------------------
  logic                            hsel;
  logic       [        31:0]       haddr;
  logic       [         1:0]       htrans;
  logic                            hwrite;
  logic       [         2:0]       hsize;
  logic       [         2:0]       hburst;
  logic       [         3:0]       hprot;
  logic       [        63:0]       hwdata;
  logic                            hreadyout;
  logic                            hresp;
  logic       [        63:0]       hrdata;
  logic       [         7:0]       hrdata_check;
  flash_req_t [N_MACROS-1:0]       test_flash;
  logic       [N_MACROS-1:0]       yield;
  logic       [N_MACROS-1:0]       preempt;
  logic       [N_MACROS-1:0]       locked;
  logic       [N_MACROS-1:0][63:0] spare_map;
  flash_req_t [N_MACROS-1:0]       macro_req;
  flash_rsp_t [N_MACROS-1:0]       macro_rsp;

  int                              stub_mode         [N_MACROS];
  logic                            stuck_busy        [N_MACROS];
  int                              stub_activity     [N_MACROS];
  int                              stub_pulse_left   [N_MACROS];
  logic                            stub_pulse_erase  [N_MACROS];
  int                              stub_splits       [N_MACROS];
  int                              stub_last_preempts[N_MACROS];

  zmb_func_arbiter #(
      .N_MACROS      (N_MACROS),
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_hsel        (hsel),
      .i_haddr       (haddr),
      .i_htrans      (htrans),
      .i_hwrite      (hwrite),
      .i_hsize       (hsize),
      .i_hburst      (hburst),
      .i_hprot       (hprot),
      .i_hwdata      (hwdata),
      .i_hready      (hreadyout),
      .o_hreadyout   (hreadyout),
      .o_hresp       (hresp),
      .o_hrdata      (hrdata),
      .o_hrdata_check(hrdata_check),
      .i_test_flash  (test_flash),
      .i_yield       (yield),
      .o_preempt     (preempt),
      .i_locked      (locked),
      .i_spare_map   (spare_map),
      .o_flash       (macro_req),
      .i_flash       (macro_rsp)
  );

  for (genvar m = 0; m < N_MACROS; m++) begin : gen_macro
    tb_func_arbiter_stub #(
        .MACRO      (m),
        .T_ACC      (T_ACC),
        .WORD_BITS  (WORD_BITS),
        .OFFSET_BITS(OFFSET_BITS)
    ) u_stub (
        .i_clk                (clk),
        .i_rst_n              (rst_n),
        .i_link_rst_n         (link_rst_n[m]),
        .i_mode               (stub_mode[m]),
        .i_preempt            (preempt[m]),
        .i_flash              (macro_rsp[m]),
        .o_flash              (test_flash[m]),
        .o_yield              (yield[m]),
        .o_activity           (stub_activity[m]),
        .o_pulse_left         (stub_pulse_left[m]),
        .o_pulse_erase        (stub_pulse_erase[m]),
        .o_splits             (stub_splits[m]),
        .o_last_cycle_preempts(stub_last_preempts[m])
    );

    tb_func_arbiter_macro #(
        .MACRO(m),
        .T_ACC(T_ACC),
        .T_HV (T_HV)
    ) u_macro (
        .i_clk       (clk),
        .i_power_on_n(power_on_n),
        .i_rst_n     (rst_n),
        .i_stuck_busy(stuck_busy[m]),
        .i_req       (macro_req[m]),
        .o_rsp       (macro_rsp[m])
    );
  end

  // ---------------------------------------------------------------------------
  // Failure and statistics
  // ---------------------------------------------------------------------------
  task automatic fail(string reason);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  // Comparisons of seen against expected, for the pass line
  int checks = 0;

  task automatic check_that(bit ok, string reason);
    checks++;
    if (!ok) fail(reason);
  endtask

  int okay_count;
  int error_count;
  int idle_path_count;
  int kept_count;
  int cancel_count;
  int worst_latency;
  int last_latency;
  int idle_latency_min;
  int idle_latency_max;
  int activity_count   [ACT_COUNT];
  int activity_worst   [ACT_COUNT];
  int spare_error_count;
  int spare_okay_count;
  int locked_okay_count;
  int write_error_count;
  int macro_error_count;
  int range_error_count;
  int watchdog_count;
  int reset_error_count;
  int busy_wait_count;

  initial begin
    okay_count        = 0;
    error_count       = 0;
    idle_path_count   = 0;
    kept_count        = 0;
    cancel_count      = 0;
    worst_latency     = 0;
    last_latency      = 0;
    idle_latency_min  = 1 << 30;
    idle_latency_max  = 0;
    spare_error_count = 0;
    spare_okay_count  = 0;
    locked_okay_count = 0;
    write_error_count = 0;
    macro_error_count = 0;
    range_error_count = 0;
    watchdog_count    = 0;
    reset_error_count = 0;
    busy_wait_count   = 0;
    for (int a = 0; a < ACT_COUNT; a++) begin
      activity_count[a] = 0;
      activity_worst[a] = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // AHB master and response model
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          transfer;
    bit          other_slave;
    bit          write;
    logic [31:0] haddr;
  } plan_t;

  typedef struct {
    bit          valid;
    bit          ours;
    bit          write;
    logic [31:0] haddr;
    int          macro;
    addr_t       word;
    int          accept_cycle;
    bit          decode_error;
    bit          spare_error;
    bit          range_error;
    bit          watchdog;
    bit          reset_seen;
    bit          idle_path;
    bit          kept;
    bit          busy_at_accept;
    bit          locked_at_accept;
    bit          spare_at_accept;
    int          activity;
    data_t       data;
  } transfer_t;

  plan_t     plan            [$];
  transfer_t address_phase;
  transfer_t data_phase;
  bit        last_okay_valid;
  int        last_okay_macro;

  initial begin
    address_phase.valid = 1'b0;
    data_phase.valid    = 1'b0;
    hsel                = 1'b0;
    htrans              = HTRANS_IDLE;
    haddr               = '0;
    hwrite              = 1'b0;
    hsize               = 3'd3;
    hburst              = 3'd0;
    hprot               = 4'd3;
    hwdata              = '0;
  end

  function automatic int sector_of(addr_t word);
    return int'(word[OFFSET_BITS+:SECTOR_BITS]);
  endfunction

  // Expected response, from the values the DUT samples with the address phase
  function automatic transfer_t accept_transfer(transfer_t request);
    transfer_t t;
    int        m;
    t                  = request;
    t.macro            = int'(t.haddr[21:20]);
    t.word             = t.haddr[19:3];
    t.accept_cycle     = cycle;
    t.reset_seen       = !rst_n;
    t.range_error      = (t.word & ~WORD_MASK) != '0;
    t.spare_error      = 1'b0;
    t.watchdog         = 1'b0;
    t.idle_path        = 1'b0;
    t.kept             = 1'b0;
    t.activity         = ACT_YIELDED;
    t.busy_at_accept   = 1'b0;
    t.locked_at_accept = 1'b0;
    t.spare_at_accept  = 1'b0;
    t.data             = word_content(t.macro, t.word, MARGIN_NORMAL);
    if (t.macro < N_MACROS) begin
      m = t.macro;
      t.spare_error = !t.write && !t.range_error && locked[m] && spare_map[m][sector_of(t.word)];
      t.activity = stub_activity[m];
      t.busy_at_accept = macro_rsp[m].busy;
      t.locked_at_accept = locked[m];
      t.spare_at_accept = spare_map[m][sector_of(t.word)];
    end
    t.decode_error = t.write || t.macro >= N_MACROS || t.range_error || t.spare_error;
    if (!t.decode_error) begin
      t.watchdog  = stuck_busy[m];
      t.idle_path = t.activity == ACT_YIELDED && !macro_rsp[m].busy && !stuck_busy[m];
      t.kept      = last_okay_valid && last_okay_macro == m && !stuck_busy[m];
    end
    return t;
  endfunction

  // A link reset near a read can leave an erase for the port to lower, so the
  // read after it is no longer on the exact idle path
  int last_link_reset[N_MACROS];

  initial begin
    for (int m = 0; m < N_MACROS; m++) begin
      last_link_reset[m] = -1000;
    end
  end

  always @(posedge clk) begin
    for (int m = 0; m < N_MACROS; m++) begin
      if (link_rst_n[m] !== 1'b1) begin
        last_link_reset[m] = cycle;
      end
    end
  end

  task automatic finish_transfer(transfer_t t);
    int    latency;
    bit    link_reset_near;
    bit    expect_error;
    string reason;
    latency = cycle - t.accept_cycle;
    link_reset_near = t.macro < N_MACROS
                    && last_link_reset[t.macro] >= t.accept_cycle - T_ACC - T_HV - 2;
    expect_error = t.decode_error || t.watchdog || t.reset_seen;
    last_okay_valid = 1'b0;
    checks++;
    if (!t.ours) begin
      if (hresp !== 1'b0) begin
        fail("ERROR on a transfer to another slave");
      end
      return;
    end
    if (hresp !== expect_error) begin
      reason = $sformatf("HRESP %b, expected %b", hresp, expect_error);
      fail($sformatf("%s, haddr %h write %0d cycle %0d", reason, t.haddr, t.write, t.accept_cycle));
    end
    if (expect_error) begin
      error_count++;
      if (t.reset_seen) begin
        reset_error_count++;
      end else if (t.decode_error) begin
        checks++;
        if (latency != 2) begin
          fail($sformatf("decode ERROR took %0d cycles", latency));
        end
        if (t.write) write_error_count++;
        else if (t.macro >= N_MACROS) macro_error_count++;
        else if (t.range_error) range_error_count++;
        else spare_error_count++;
      end else begin
        checks++;
        if (latency != WATCHDOG_LIMIT + 1) begin
          fail($sformatf("watchdog ERROR after %0d cycles", latency));
        end
        watchdog_count++;
      end
      return;
    end
    checks += 2;
    if ({hrdata_check, hrdata} !== t.data) begin
      reason = $sformatf("HRDATA %h %h, expected %h", hrdata_check, hrdata, t.data);
      fail($sformatf("%s, macro %0d word %h", reason, t.macro, t.word));
    end
    if (latency < L_IDLE || latency > LATENCY_LIMIT) begin
      reason = activity_name(t.activity);
      fail($sformatf("latency %0d over the limit, stub activity %s", latency, reason));
    end
    if ((t.idle_path || t.kept) && !link_reset_near) checks++;
    if ((t.idle_path || t.kept) && !link_reset_near && latency != L_IDLE) begin
      reason = t.kept ? "kept" : "idle";
      fail($sformatf("latency %0d on the %s path", latency, reason));
    end
    okay_count++;
    if (t.idle_path) begin
      idle_path_count++;
      idle_latency_min = (latency < idle_latency_min) ? latency : idle_latency_min;
      idle_latency_max = (latency > idle_latency_max) ? latency : idle_latency_max;
    end
    if (t.kept) kept_count++;
    if (t.busy_at_accept) busy_wait_count++;
    check_that(!(t.locked_at_accept && t.spare_at_accept),
               "read of a spare sector served while locked");
    if (t.spare_at_accept) spare_okay_count++;
    if (t.locked_at_accept) locked_okay_count++;
    activity_count[t.activity]++;
    if (latency > activity_worst[t.activity]) activity_worst[t.activity] = latency;
    if (latency > worst_latency) worst_latency = latency;
    last_latency = latency;
    last_okay_valid = 1'b1;
    last_okay_macro = t.macro;
  endtask

  // A legal read raises preempt in its address phase and holds it until the
  // data is captured; no preempt is raised without such a read.
  task automatic check_preempt();
    transfer_t request;
    bit        address_claim;
    bit        data_claim;
    if (cycle <= 2 || rst_n !== 1'b1) begin
      return;
    end
    request = address_phase;
    if (request.valid && request.ours && hreadyout === 1'b1) begin
      request = accept_transfer(request);
    end else begin
      request.valid = 1'b0;
    end
    for (int m = 0; m < N_MACROS; m++) begin
      address_claim = request.valid && !request.decode_error && request.macro == m;
      data_claim = data_phase.valid && data_phase.ours && !data_phase.decode_error
                 && data_phase.macro == m && !data_phase.reset_seen;
      checks++;
      if (address_claim && preempt[m] !== 1'b1) begin
        fail($sformatf("no preempt on macro %0d in the address phase", m));
      end
      if (data_claim && !data_phase.watchdog && hreadyout === 1'b0 && preempt[m] !== 1'b1) begin
        fail($sformatf("preempt on macro %0d dropped before the data was captured", m));
      end
      if (preempt[m] === 1'b1 && !address_claim && !data_claim) begin
        fail($sformatf("preempt on macro %0d without a read", m));
      end
    end
  endtask

  // Internal state is updated with blocking assignments and is read by the
  // test sequences at the falling edge only, so the two never race.
  always @(posedge clk) begin
    bit    complete;
    plan_t next;
    check_preempt();
    if (data_phase.valid && rst_n !== 1'b1) begin
      data_phase.reset_seen = 1'b1;
    end
    complete = data_phase.valid && hreadyout === 1'b1;
    if (complete) begin
      finish_transfer(data_phase);
    end else if (hreadyout === 1'b1) begin
      last_okay_valid = 1'b0;
    end

    if (address_phase.valid && hreadyout === 1'b1) begin
      data_phase       = accept_transfer(address_phase);
      data_phase.valid = 1'b1;
    end else if (complete) begin
      data_phase.valid = 1'b0;
    end

    if (!address_phase.valid || hreadyout === 1'b1) begin
      next = '{transfer: 1'b0, other_slave: 1'b0, write: 1'b0, haddr: $urandom};
      if (plan.size() > 0) begin
        next = plan.pop_front();
      end
      address_phase.valid = next.transfer;
      address_phase.ours  = !next.other_slave;
      address_phase.write = next.write;
      address_phase.haddr = next.haddr;
      hsel   <= next.transfer ? !next.other_slave : 1'($urandom);
      htrans <= next.transfer ? HTRANS_NONSEQ : HTRANS_IDLE;
      haddr  <= next.haddr;
      hwrite <= next.write;
      hprot  <= 4'($urandom);
      hsize  <= 3'($urandom_range(3));
      hburst <= 3'($urandom);
    end else if (hresp === 1'b1 && $urandom_range(1) == 0) begin
      // The first ERROR cycle lets the master drop its pending transfer
      address_phase.valid = 1'b0;
      htrans <= HTRANS_IDLE;
      cancel_count++;
    end
    hwdata <= {$urandom, $urandom};
  end

  // ---------------------------------------------------------------------------
  // Bus and handshake monitor
  // ---------------------------------------------------------------------------
  logic                previous_hresp;
  logic                previous_hreadyout;
  logic [N_MACROS-1:0] previous_arbiter_read;
  int                  arbiter_reads;
  bit                  resets_injected;

  initial begin
    arbiter_reads   = 0;
    resets_injected = 1'b0;
  end

  always @(posedge clk) begin
    for (int m = 0; m < N_MACROS; m++) begin
      if (cycle > 2 && rst_n === 1'b1 && yield[m] && macro_req[m].read
          && !previous_arbiter_read[m]) begin
        arbiter_reads++;
      end
      previous_arbiter_read[m] <= yield[m] && macro_req[m].read;
    end
  end

  always @(posedge clk) begin
    if (cycle > 2) begin
      if (previous_hresp && !previous_hreadyout && !(hresp && hreadyout)) begin
        fail("ERROR response without its second cycle");
      end
      if (hresp && hreadyout && !(previous_hresp && !previous_hreadyout)) begin
        fail("ERROR response without its first cycle");
      end
      if (!rst_n && !hresp && !hreadyout) begin
        fail("wait state during reset");
      end
      if (!rst_n && preempt != '0) begin
        fail("preempt during reset");
      end
      for (int m = 0; m < N_MACROS; m++) begin
        if (yield[m] && macro_req[m].prog) begin
          fail($sformatf("program pulse on macro %0d while yielded", m));
        end
      end
    end
    previous_hresp     <= hresp;
    previous_hreadyout <= hreadyout;
  end

  // ---------------------------------------------------------------------------
  // Erase held by the port across a link reset
  // ---------------------------------------------------------------------------
  // A read under a held erase means the stub dropped its erase while the port
  // kept the macro parked. A lowered erase is one the port ended itself after
  // the stub had dropped it, and it must be followed by the pins coming back.
  logic [N_MACROS-1:0] previous_test_erase;
  logic [N_MACROS-1:0] previous_macro_erase;
  logic [N_MACROS-1:0] previous_macro_read;
  int                  held_reads;
  int                  reset_starts;
  int                  port_lowered;

  initial begin
    held_reads   = 0;
    reset_starts = 0;
    port_lowered = 0;
  end

  always @(posedge clk) begin
    for (int m = 0; m < N_MACROS; m++) begin
      if (cycle > 2 && rst_n === 1'b1) begin
        if (macro_req[m].read && !previous_macro_read[m] && previous_test_erase[m]
            && !test_flash[m].erase) begin
          reset_starts++;
        end
        if (macro_req[m].read && macro_req[m].erase && !test_flash[m].erase) begin
          held_reads++;
        end
        if (previous_macro_erase[m] && !macro_req[m].erase && !previous_test_erase[m]) begin
          port_lowered++;
          if (!macro_req[m].suspend) begin
            fail($sformatf("macro %0d erase lowered without suspend held", m));
          end
        end
      end
      previous_test_erase[m]  <= test_flash[m].erase;
      previous_macro_erase[m] <= macro_req[m].erase;
      previous_macro_read[m]  <= macro_req[m].read;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  task automatic tick(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  function automatic string padded_name(int activity);
    string name;
    name = activity_name(activity);
    while (name.len() < 22) name = {name, " "};
    return name;
  endfunction

  function automatic logic [31:0] make_haddr(int macro, addr_t word);
    return {10'($urandom), 2'(macro), word, 3'($urandom)};
  endfunction

  function automatic addr_t random_word();
    return addr_t'($urandom) & WORD_MASK;
  endfunction

  task automatic push_access(int macro, addr_t word, bit write = 1'b0);
    plan.push_back('{transfer: 1'b1, other_slave: 1'b0, write: write,
                   haddr: make_haddr(macro, word)});
  endtask

  task automatic push_idle(int count);
    repeat (count) plan.push_back('{transfer: 1'b0, other_slave: 1'b0, write: 1'b0, haddr: '0});
  endtask

  task automatic push_other_slave();
    plan.push_back('{transfer: 1'b1, other_slave: 1'b1, write: 1'($urandom), haddr: $urandom});
  endtask

  task automatic wait_idle();
    while (plan.size() != 0 || address_phase.valid || data_phase.valid) begin
      tick();
    end
  endtask

  // Keeps the plan short so that mode and lock changes meet live traffic
  task automatic wait_plan(int depth);
    while (plan.size() > depth) begin
      tick();
    end
  endtask

  task automatic set_modes(int mode);
    for (int m = 0; m < N_MACROS; m++) begin
      stub_mode[m] = mode;
    end
  endtask

  task automatic reset_for(int first, int count);
    resets_injected = 1'b1;
    for (int c = first; c < first + count; c++) begin
      reset_low[c] = 1'b1;
    end
  endtask

  task automatic link_reset_for(int macro, int first, int count);
    for (int c = first; c < first + count; c++) begin
      if (!link_reset_low.exists(c)) begin
        link_reset_low[c] = '0;
      end
      link_reset_low[c][macro] = 1'b1;
    end
  endtask

  // One random transfer: mostly legal reads, with bursts to one macro
  task automatic push_random(int error_weight, int gap_limit);
    int    choice;
    int    kind;
    int    macro;
    int    high_bit;
    addr_t word;
    choice   = $urandom_range(99);
    kind     = $urandom_range(3);
    macro    = $urandom_range(N_MACROS - 1);
    high_bit = WORD_BITS + $urandom_range(ADDR_W - WORD_BITS - 1);
    word     = random_word();
    // With every macro index mapped, an address out of range takes its place
    if (kind == 1 && N_MACROS == MAX_MACROS) begin
      kind = 2;
    end
    if (choice < error_weight) begin
      case (kind)
        0:       push_access(macro, word, 1'b1);
        1:       push_access(N_MACROS + $urandom_range(MAX_MACROS - 1 - N_MACROS), word);
        2:       push_access(macro, word | (addr_t'(1) << high_bit));
        default: push_other_slave();
      endcase
    end else if (choice < error_weight + 20) begin
      repeat (1 + $urandom_range(3)) push_access(macro, random_word());
    end else begin
      push_access(macro, word);
    end
    if ($urandom_range(2) == 0) begin
      push_idle($urandom_range(gap_limit));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_idle_latency();
    set_modes(MODE_IDLE);
    tick(20);
    repeat (600) begin
      push_random(0, 3);
      wait_plan(4);
    end
    wait_idle();
    check_that(idle_path_count >= 300 && idle_latency_min == L_IDLE && idle_latency_max == L_IDLE,
               $sformatf("idle latency %0d..%0d", idle_latency_min, idle_latency_max));
    $display("L_idle = %0d cycles over %0d idle-path reads (%0d kept)", idle_latency_max,
             idle_path_count, kept_count);
    $display("TARGET arbiter_idle_latency cycles=%0d expected=%0d PASS", idle_latency_max, L_IDLE);
  endtask

  task automatic test_latency_modes();
    int modes  [5] = '{MODE_READ, MODE_PROGRAM, MODE_ERASE, MODE_PARKED, MODE_MIXED};
    int splits;
    foreach (modes[i]) begin
      set_modes(modes[i]);
      tick(30);
      repeat (500) begin
        push_random(0, 10);
        wait_plan(3);
      end
      wait_idle();
    end
    for (int a = 0; a < ACT_COUNT; a++) begin
      $display("latency with stub %s: %5d reads, worst %0d (L_idle + %0d)", padded_name(a),
               activity_count[a], activity_worst[a], activity_worst[a] - L_IDLE);
      check_that(activity_count[a] != 0,
                 $sformatf("no read met stub state %s", activity_name(a)));
    end
    splits = 0;
    for (int m = 0; m < N_MACROS; m++) begin
      splits += stub_splits[m];
    end
    $display("worst latency %0d cycles, limit L_idle + 4 = %0d, %0d pulses split", worst_latency,
             LATENCY_LIMIT, splits);
    $display("TARGET arbiter_read_latency idle=%0d worst=%0d limit=%0d reads=%0d %s", L_IDLE,
             worst_latency, LATENCY_LIMIT, okay_count,
             (worst_latency <= LATENCY_LIMIT) ? "PASS" : "FAIL");
  endtask

  task automatic test_spare();
    set_modes(MODE_MIXED);
    tick(20);
    for (int round = 0; round < 40; round++) begin
      for (int m = 0; m < N_MACROS; m++) begin
        locked[m]    = 1'($urandom);
        spare_map[m] = {$urandom, $urandom};
      end
      repeat (40) begin
        push_random(0, 4);
        wait_plan(2);
      end
    end
    wait_idle();
    $display("spare: %0d ERROR while locked, %0d served unlocked, %0d served locked",
             spare_error_count, spare_okay_count, locked_okay_count);
    check_that(spare_error_count != 0 && spare_okay_count != 0 && locked_okay_count != 0,
               "spare sector cases not all reached");
  endtask

  task automatic test_bad_access();
    set_modes(MODE_MIXED);
    tick(20);
    repeat (1500) begin
      push_random(30, 4);
      wait_plan(3);
    end
    wait_idle();
    $display("bad access: %0d writes, %0d unmapped macros, %0d out of range, %0d cancelled",
             write_error_count, macro_error_count, range_error_count, cancel_count);
    if (write_error_count == 0 || range_error_count == 0
        || (N_MACROS < MAX_MACROS && macro_error_count == 0)) begin
      fail("bad access cases not all reached");
    end
  endtask

  task automatic test_watchdog();
    set_modes(MODE_MIXED);
    stub_mode[0] = MODE_IDLE;
    tick(20);
    while (stub_activity[0] != ACT_YIELDED || macro_rsp[0].busy) tick();
    stuck_busy[0] = 1'b1;
    for (int i = 0; i < 6; i++) begin
      push_access(0, random_word());
      push_access(1 + i % (N_MACROS - 1), random_word());
      push_idle($urandom_range(3));
    end
    wait_idle();
    stuck_busy[0] = 1'b0;
    tick(5);
    repeat (20) push_access(0, random_word());
    wait_idle();
    $display("watchdog: %0d ERROR responses after %0d cycles", watchdog_count, WATCHDOG_LIMIT + 1);
    check_that(watchdog_count == 6, "watchdog count");
  endtask

  task automatic test_reset_address_phase();
    int length;
    for (int round = 0; round < 40; round++) begin
      stub_mode[$urandom_range(N_MACROS-1)] = MODE_READ + $urandom_range(4);
      tick($urandom_range(40));
      wait_idle();
      length = 1 + $urandom_range(3);
      if (round % 2 == 0) begin
        // Address phase in the first reset cycle
        reset_for(cycle + 1, length);
        push_access($urandom_range(N_MACROS - 1), random_word());
      end else begin
        // Address phase in the last reset cycle
        reset_for(cycle + 1, length);
        tick(length - 1);
        push_access($urandom_range(N_MACROS - 1), random_word());
      end
      wait_idle();
      tick(2);
    end
    $display("reset in the address phase: %0d ERROR responses", reset_error_count);
    check_that(reset_error_count == 40,
               "reset in the address phase did not give ERROR every time");
  endtask

  task automatic test_reset_data_phase();
    int offset;
    for (int round = 0; round < 60; round++) begin
      set_modes((round % 3 == 0) ? MODE_IDLE : MODE_READ + $urandom_range(4));
      tick($urandom_range(40));
      wait_idle();
      offset = 1 + round % (L_IDLE + 1);
      push_access($urandom_range(N_MACROS - 1), random_word());
      while (!(address_phase.valid && hreadyout)) tick();
      reset_for(cycle + offset, 1 + $urandom_range(2));
      wait_idle();
      tick(4);
    end
    $display("reset in the data phase: %0d ERROR responses, %0d OKAY", reset_error_count,
             okay_count);
    check_that(reset_error_count >= 40, "too few transfers met the reset in their data phase");
  endtask

  task automatic test_first_cycle_after_reset();
    int length;
    for (int round = 0; round < 40; round++) begin
      set_modes(MODE_READ + $urandom_range(4));
      tick(5 + $urandom_range(30));
      wait_idle();
      length = 1 + $urandom_range(2);
      reset_for(cycle + 1, length);
      tick(length);
      push_access($urandom_range(N_MACROS - 1), random_word());
      push_access($urandom_range(N_MACROS - 1), random_word());
      wait_idle();
    end
    $display("first cycle after reset: %0d OKAY, %0d ERROR, %0d waited for busy", okay_count,
             error_count, busy_wait_count);
    check_that(okay_count == 80 && error_count == 0, "access after reset not served");
  endtask

  task automatic test_final_pulse_cycle();
    int last_preempts;
    int target;
    target = 0;
    set_modes(MODE_IDLE);
    for (int round = 0; round < 24; round++) begin
      stub_mode[target] = (round % 2 == 0) ? MODE_ERASE : MODE_PROGRAM;
      wait_idle();
      while (!(stub_pulse_left[target] == 2 && stub_pulse_erase[target] == (round % 2 == 0)
               && !address_phase.valid && !data_phase.valid && plan.size() == 0)) begin
        tick();
      end
      last_preempts = stub_last_preempts[target];
      push_access(target, random_word());
      wait_idle();
      check_that(stub_last_preempts[target] == last_preempts + 1,
                 "preempt did not land in the final pulse cycle");
      stub_mode[target] = MODE_IDLE;
      target = (target + 1) % N_MACROS;
    end
    $display("read in the final pulse cycle: 24 reads, worst latency %0d", worst_latency);
    check_that(worst_latency == L_IDLE + T_HV + 1, $sformatf(
               "final-cycle latency %0d, expected %0d", worst_latency, L_IDLE + T_HV + 1));
  endtask

  task automatic test_random();
    for (int round = 0; round < 30; round++) begin
      for (int m = 0; m < N_MACROS; m++) begin
        stub_mode[m] = $urandom_range(MODE_COUNT - 1);
        locked[m]    = 1'($urandom);
        spare_map[m] = {$urandom, $urandom};
      end
      repeat (100) begin
        push_random(10, 6);
        wait_plan(3);
        if ($urandom_range(199) == 0) begin
          reset_for(cycle + 1 + $urandom_range(3), 1 + $urandom_range(3));
        end
      end
    end
    wait_idle();
    for (int a = 0; a < ACT_COUNT; a++) begin
      $display("latency with stub %s: %5d reads, worst %0d", padded_name(a), activity_count[a],
               activity_worst[a]);
    end
    $display("random: %0d OKAY, %0d ERROR (%0d by reset), worst latency %0d", okay_count,
             error_count, reset_error_count, worst_latency);
  endtask

  // A parked erase on one macro, a burst of reads to it, and a link reset of
  // its stub placed at offset cycles from the first address phase. Every read
  // must end OKAY within the bound, and the pins must be the stub's again once
  // the burst is over and busy is low.
  task automatic link_reset_round(int macro, int offset, int reads);
    localparam int LEAD = 5;
    int reset_cycle;
    stub_mode[macro] = MODE_PARKED;
    wait_idle();
    while (stub_activity[macro] != ACT_PARKED || macro_rsp[macro].busy) tick();
    reset_cycle = cycle + 1 + LEAD + offset;
    link_reset_for(macro, reset_cycle, 1 + $urandom_range(2));
    push_idle(LEAD);
    repeat (reads) push_access(macro, random_word());
    wait_idle();
    while (cycle < reset_cycle + 4) tick();
    tick(T_HV + 2);
    check_that(macro_req[macro] === test_flash[macro],
               $sformatf("pins of macro %0d not returned after the link reset", macro));
  endtask

  task automatic test_link_reset_read_in_flight();
    set_modes(MODE_IDLE);
    tick(20);
    for (int round = 0; round < 8; round++) begin
      for (int reads = 1; reads <= 3; reads++) begin
        for (int offset = 1; offset <= reads * L_IDLE; offset++) begin
          link_reset_round(round % N_MACROS, offset, reads);
        end
      end
    end
    $display("link reset, read in flight: %0d reads under a held erase, %0d erases lowered",
             held_reads, port_lowered);
    check_that(held_reads != 0 && port_lowered != 0, "link reset under a read not reached");
  endtask

  task automatic test_link_reset_read_start();
    set_modes(MODE_IDLE);
    tick(20);
    for (int round = 0; round < 8; round++) begin
      for (int offset = -3; offset <= 0; offset++) begin
        link_reset_round(round % N_MACROS, offset, 1 + $urandom_range(1));
      end
    end
    $display("link reset, read about to start: %0d reads started at the reset, %0d lowered",
             reset_starts, port_lowered);
    check_that(reset_starts != 0 && port_lowered != 0, "read start at a link reset not reached");
  endtask

  // An erase pulse suspended by a read, and a link reset of its stub that
  // starts on each edge from the address phase to the end of the recovery.
  // The read must not wait for a second recovery.
  task automatic test_link_reset_suspend_recovery();
    int target;
    int reset_cycle;
    int reads_before;
    int latency_worst;
    int rounds;
    target        = 0;
    latency_worst = 0;
    rounds        = 0;
    set_modes(MODE_IDLE);
    tick(20);
    for (int pass = 0; pass < 4; pass++) begin
      for (int offset = 0; offset <= T_HV + 2; offset++) begin
        for (int length = 1; length <= 3; length++) begin
          stub_mode[target] = MODE_ERASE;
          wait_idle();
          while (!(stub_activity[target] == ACT_ERASE && stub_pulse_left[target] >= 4
                   && !test_flash[target].suspend && !address_phase.valid && !data_phase.valid && plan.size() == 0)) begin
            tick();
          end
          stub_mode[target] = MODE_IDLE;
          reads_before = okay_count;
          reset_cycle = cycle + 1 + offset;
          link_reset_for(target, reset_cycle, length);
          push_access(target, random_word());
          wait_idle();
          check_that(okay_count == reads_before + 1, "read beside a link reset not served");
          check_that(last_latency <= LATENCY_LIMIT, $sformatf(
                     "latency %0d with a link reset of %0d cycles at the address phase + %0d",
                     last_latency, length, offset));
          if (last_latency > latency_worst) latency_worst = last_latency;
          while (cycle < reset_cycle + length) tick();
          for (int wait_cycles = 0; wait_cycles < 4 * T_HV + 8; wait_cycles++) begin
            if (macro_req[target] === test_flash[target] && !macro_rsp[target].busy) break;
            tick();
          end
          check_that(macro_req[target] === test_flash[target], $sformatf(
                     "pins of macro %0d not returned after the link reset", target));
          target = (target + 1) % N_MACROS;
          rounds++;
        end
      end
    end
    $display("link reset in suspend recovery: %0d rounds, %0d reads under a held erase", rounds,
             held_reads);
    $display("worst latency %0d cycles, limit L_idle + 4 = %0d", latency_worst, LATENCY_LIMIT);
    $display("TARGET arbiter_link_reset_latency worst=%0d limit=%0d %s", latency_worst,
             LATENCY_LIMIT, (latency_worst <= LATENCY_LIMIT) ? "PASS" : "FAIL");
    check_that(held_reads != 0, "no read under an erase held across a link reset");
  endtask

  task automatic test_link_reset_random();
    for (int round = 0; round < 30; round++) begin
      for (int m = 0; m < N_MACROS; m++) begin
        stub_mode[m] = $urandom_range(MODE_COUNT - 1);
      end
      repeat (100) begin
        push_random(5, 6);
        wait_plan(3);
        if ($urandom_range(19) == 0) begin
          link_reset_for($urandom_range(N_MACROS - 1), cycle + 1 + $urandom_range(4),
                         1 + $urandom_range(2));
        end
      end
    end
    wait_idle();
    $display("link reset, random: %0d OKAY, %0d ERROR, %0d reads under a held erase, %0d lowered",
             okay_count, error_count, held_reads, port_lowered);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "random";
    end
    for (int m = 0; m < N_MACROS; m++) begin
      stub_mode[m]  = MODE_IDLE;
      stuck_busy[m] = 1'b0;
      locked[m]     = 1'b0;
      spare_map[m]  = '0;
    end
    last_okay_valid = 1'b0;
    reset_for(0, 4);
    resets_injected = 1'b0;
    tick(8);

    case (test)
      "idle_latency":                test_idle_latency();
      "latency_modes":               test_latency_modes();
      "spare":                       test_spare();
      "bad_access":                  test_bad_access();
      "watchdog":                    test_watchdog();
      "reset_address_phase":         test_reset_address_phase();
      "reset_data_phase":            test_reset_data_phase();
      "first_cycle_after_reset":     test_first_cycle_after_reset();
      "final_pulse_cycle":           test_final_pulse_cycle();
      "random":                      test_random();
      "link_reset_read_in_flight":   test_link_reset_read_in_flight();
      "link_reset_read_start":       test_link_reset_read_start();
      "link_reset_random":           test_link_reset_random();
      "link_reset_suspend_recovery": test_link_reset_suspend_recovery();
      default:                       fail($sformatf("unknown test %s", test));
    endcase

    tick(10);
    if (!resets_injected) begin
      check_that(arbiter_reads == okay_count,
                 $sformatf("%0d macro reads for %0d OKAY responses", arbiter_reads, okay_count));
    end
    $display("%s: %0d OKAY, %0d ERROR, %0d macro reads, %0d cycles", test, okay_count, error_count,
             arbiter_reads, cycle);
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
