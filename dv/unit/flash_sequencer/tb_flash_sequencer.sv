// =============================================================================
// tb_flash_sequencer.sv: flash operation sequencer unit testbench
// =============================================================================

module tb_flash_sequencer
  import zmb_pkg::*;
#(
    parameter int T_ACC = 2,
    parameter int T_HV  = 2
);

  // ---------------------------------------------------------------------------
  // Geometry and timing
  // ---------------------------------------------------------------------------
  localparam int SECTOR_BITS = 2;
  localparam int ROW_BITS = 3;
  localparam int COL_BITS = 2;
  localparam int WATCHDOG_LIMIT = 40;
  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int WORD_BITS = SECTOR_BITS + OFFSET_BITS;
  localparam int WORDS = 1 << WORD_BITS;
  localparam int SECTORS = 1 << SECTOR_BITS;
  localparam int SECTOR_WORDS = 1 << OFFSET_BITS;
  localparam longint CYCLE_LIMIT = 400000;
  // Longest wait from preempt to functional read: the issue edge of an idle
  // read plus the added latency max(T_ACC, T_HV + 1) of the specification
  localparam longint READ_LATENCY = longint'(((T_ACC > T_HV + 1) ? T_ACC : T_HV + 1) + 1);
  localparam data_t ONES = '1;

  // Loop bounds kept in variables, so that Verilator does not unroll the
  // nested loops over every cell
  int data_bits = DATA_W;
  int words = WORDS;
  int sectors = SECTORS;
  int sector_words = SECTOR_WORDS;

  typedef enum int {
    TR_READ,
    TR_PROG,
    TR_ERASE
  } trace_kind_e;

  typedef struct {
    trace_kind_e kind;
    addr_t       addr;
    margin_e     margin;
    data_t       wdata;
    logic        mass;
    int          cycles;
    int          segments;
    longint      start;
    logic        optional;
  } trace_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n;
  // Reset of the sequencer alone, as a link reset of its wrapper
  logic         link_rst_n = 1'b1;
  logic         op_valid;
  queue_op_t    op;
  logic         op_ready;
  width_t       prog_width;
  width_t       soft_width;
  width_t       erase_width;
  width_t       erase_prescale;
  pulse_count_t prog_max;
  pulse_count_t erase_max;
  pulse_count_t soft_max;
  logic         halt_mode;
  logic         start;
  logic         abort;
  logic         diag_busy;
  logic         halted;
  logic         result_valid;
  result_t      result;
  flash_req_t   dut_pins;
  flash_req_t   seq_pins;
  flash_rsp_t   macro_rsp;
  logic         preempt;
  logic         yield;
  logic         seq_busy;
  longint       cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  zmb_flash_sequencer #(
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n && link_rst_n),
      .i_op_valid      (op_valid),
      .i_op            (op),
      .o_op_ready      (op_ready),
      .i_prog_width    (prog_width),
      .i_soft_width    (soft_width),
      .i_erase_width   (erase_width),
      .i_erase_prescale(erase_prescale),
      .i_prog_max      (prog_max),
      .i_erase_max     (erase_max),
      .i_soft_max      (soft_max),
      .i_halt_mode     (halt_mode),
      .i_start         (start),
      .i_abort         (abort),
      .i_diag_busy     (diag_busy),
      .i_halted        (halted),
      .o_result_valid  (result_valid),
      .o_result        (result),
      .o_flash         (dut_pins),
      .i_flash         (macro_rsp),
      .i_preempt       (preempt),
      .o_yield         (yield),
      .o_busy          (seq_busy)
  );

  // The design may start from random state, so the macro model and the checks
  // see its pins low until the first reset edge.
  logic reset_seen = 1'b0;

  assign seq_pins = reset_seen ? dut_pins : '0;

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) fail("watchdog");
  end

  // Comparisons of seen against expected, for the pass line
  int checks = 0;

  task automatic check_that(logic ok, string reason);
    checks++;
    if (!ok) fail(reason);
  endtask

  // ---------------------------------------------------------------------------
  // Test knobs, written by the test thread only
  // ---------------------------------------------------------------------------
  int        cfg_prog_need               [WORDS] [DATA_W];
  int        cfg_erase_need              [WORDS];
  data_t     cfg_oe_mask                 [WORDS];
  int        cfg_soft_need               [WORDS];
  data_t     cfg_content                 [WORDS];
  logic      cfg_stuck_busy = 1'b0;
  logic      cfg_stuck_after_prog = 1'b0;
  int        cfg_recovery_extra = 0;
  int        cfg_start_busy = 0;
  int        cfg_abort_busy = 0;
  int        cfg_release_busy = 0;
  int        model_load_req = 0;
  int        arb_rate = 0;
  int        arb_keep_max = 1;
  int        arb_pulse_rate = 0;
  int        arb_pulse_req = 0;
  longint    arb_directed = -1;
  int        stall_rate = 0;
  int        continue_delay = 20;
  logic      check_latency = 1'b1;
  queue_op_t stage_ops                   [    $];
  int        cmd_req = 0;

  function automatic int eff(int value);
    return (value == 0) ? 1 : value;
  endfunction

  function automatic int prog_cycles();
    return eff(int'(prog_width));
  endfunction

  function automatic int soft_cycles();
    return eff(int'(soft_width));
  endfunction

  function automatic int erase_cycles();
    return eff(int'(erase_width)) * (int'(erase_prescale) + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Flash macro model
  // ---------------------------------------------------------------------------
  // Ideal cells counted in cycles under pulse. A bit programs after its own
  // number of full program widths, a word erases after its own number of full
  // erase widths on its sector, and an over-erased word needs its own number of
  // soft widths.
  data_t   cell_prog           [  WORDS];
  int      prog_acc            [  WORDS] [DATA_W];
  int      erase_acc           [SECTORS];
  logic    erased              [  WORDS];
  data_t   oe_left             [  WORDS];
  int      soft_acc            [  WORDS];
  int      model_load_seen = 0;
  logic    stuck_now = 1'b0;
  int      extra_busy = 0;
  logic    abort_due = 1'b0;
  logic    model_preempt_q = 1'b0;

  addr_t   arb_addr;
  logic    arb_read;
  addr_t   m_addr;
  logic    m_read;
  margin_e m_margin;
  logic    prog_q = 1'b0;
  logic    erase_q = 1'b0;
  logic    suspend_q = 1'b0;
  logic    busy_q = 1'b0;
  logic    m_read_q = 1'b0;
  addr_t   m_addr_q;
  margin_e m_margin_q;
  addr_t   seq_addr_q;
  data_t   seq_wdata_q;
  margin_e seq_margin_q;
  logic    rst_q = 1'b0;
  int      hv_left = 0;
  int      since_start = 100;
  int      access_left = 0;
  addr_t   access_addr;
  margin_e access_margin;
  logic    access_test;
  data_t   access_data;
  data_t   rdata_q;
  data_t   arb_expected;
  logic    hv_event;
  logic    model_busy;
  logic    applied;
  logic    read_start;

  assign m_addr = yield ? arb_addr : seq_pins.addr;
  assign m_read = yield ? arb_read : seq_pins.read;
  assign m_margin = yield ? MARGIN_NORMAL : seq_pins.margin;
  assign applied = seq_pins.prog || (seq_pins.erase && !seq_pins.suspend);
  assign hv_event = (prog_q && !seq_pins.prog) || (erase_q && !seq_pins.erase) ||
                    (seq_pins.suspend && !suspend_q && erase_q);
  assign model_busy = cfg_stuck_busy || stuck_now || applied || hv_event || (hv_left > 0) ||
                      (extra_busy > 0);
  assign read_start = m_read && (!m_read_q || since_start == T_ACC);
  assign macro_rsp.busy = model_busy;
  assign macro_rsp.rdata = rdata_q;

  function automatic data_t cell_read(int a, margin_e margin);
    case (margin)
      MARGIN_ERASE_VERIFY:
      return erased[a] ? ONES : (~cell_prog[a] & ~(data_t'(1) << (a % DATA_W)));
      MARGIN_OVER_ERASE: return ~oe_left[a];
      default: return ~cell_prog[a];
    endcase
  endfunction

  always @(posedge clk) begin
    automatic data_t value;
    automatic int    a;

    // Load the configured content
    if (model_load_req != model_load_seen) begin
      model_load_seen = model_load_req;
      for (int w = 0; w < words; w++) begin
        cell_prog[w] = ~cfg_content[w];
        erased[w]    = 1'b0;
        oe_left[w]   = '0;
        soft_acc[w]  = 0;
        for (int b = 0; b < data_bits; b++) prog_acc[w][b] = 0;
      end
      for (int s = 0; s < sectors; s++) erase_acc[s] = 0;
      stuck_now <= 1'b0;
    end

    // Recovery time
    if (hv_event) hv_left <= T_HV - 1 + cfg_recovery_extra;
    else if (hv_left > 0) hv_left <= hv_left - 1;
    if (cfg_stuck_after_prog && prog_q && !seq_pins.prog) stuck_now <= 1'b1;

    // Busy stretches without a pulse
    // The stretch of an abort waits for the end of a read in flight, because
    // busy is never high during a read. The release stretch starts in the
    // first cycle after a functional read gives the macro back.
    if (abort && cfg_abort_busy > 0) abort_due = 1'b1;
    if (start && cfg_start_busy > 0) begin
      extra_busy <= cfg_start_busy;
    end else if (abort_due && !m_read) begin
      abort_due = 1'b0;
      extra_busy <= cfg_abort_busy;
    end else if (cfg_release_busy > 0 && model_preempt_q && !preempt) begin
      extra_busy <= cfg_release_busy;
    end else if (extra_busy > 0) begin
      extra_busy <= extra_busy - 1;
    end
    model_preempt_q <= preempt;

    // Program and soft program
    if (seq_pins.prog) begin
      a = int'(m_addr);
      if (oe_left[a] != '0) begin
        if ((~seq_pins.wdata & oe_left[a]) != '0) begin
          soft_acc[a]++;
          if (soft_acc[a] >= cfg_soft_need[a] * soft_cycles()) oe_left[a] = '0;
        end
      end else begin
        for (int b = 0; b < data_bits; b++) begin
          if (!seq_pins.wdata[b]) begin
            prog_acc[a][b]++;
            if (prog_acc[a][b] >= cfg_prog_need[a][b] * prog_cycles() && !cell_prog[a][b]) begin
              cell_prog[a][b] = 1'b1;
              erased[a]       = 1'b0;
            end
          end
        end
      end
    end

    // Erase
    if (seq_pins.erase && !seq_pins.suspend) begin
      for (int s = 0; s < sectors; s++) begin
        if (seq_pins.erase_mass || s == (int'(m_addr) >> OFFSET_BITS)) begin
          erase_acc[s]++;
          for (int o = 0; o < sector_words; o++) begin
            a = s * SECTOR_WORDS + o;
            if (!erased[a] && erase_acc[s] >= cfg_erase_need[a] * erase_cycles()) begin
              erased[a]    = 1'b1;
              cell_prog[a] = '0;
              oe_left[a]   = cfg_oe_mask[a];
              soft_acc[a]  = 0;
              for (int b = 0; b < data_bits; b++) prog_acc[a][b] = 0;
            end
          end
        end
      end
    end

    // Read access: data valid in the last cycle of the access only, so the
    // word taken at the start is shown T_ACC - 1 cycles later
    value = data_t'({$urandom(), $urandom(), $urandom()});
    if (read_start) begin
      since_start <= 1;
      access_left <= T_ACC - 1;
      access_addr   = m_addr;
      access_margin = m_margin;
      access_test   = !yield;
      access_data   = cell_read(int'(m_addr), m_margin);
      if (T_ACC == 2) value = access_data;
      if (yield) arb_expected <= access_data;
    end else begin
      if (since_start < 100) since_start <= since_start + 1;
      if (access_left > 0) access_left <= access_left - 1;
      if (access_left == 2) value = access_data;
    end
    rdata_q      <= value;

    prog_q       <= seq_pins.prog;
    erase_q      <= seq_pins.erase;
    suspend_q    <= seq_pins.suspend;
    busy_q       <= model_busy;
    m_read_q     <= m_read;
    m_addr_q     <= m_addr;
    m_margin_q   <= m_margin;
    seq_addr_q   <= seq_pins.addr;
    seq_wdata_q  <= seq_pins.wdata;
    seq_margin_q <= seq_pins.margin;
    rst_q        <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // Macro protocol and reset checks
  // ---------------------------------------------------------------------------
  logic  access_cont;
  addr_t erase_address;

  always @(posedge clk) begin
    if (seq_pins.erase && !erase_q) erase_address <= seq_pins.addr;
  end

  assign access_cont = (access_left > 0) && !read_start;

  always @(posedge clk) begin
    if (read_start && busy_q) fail("read started while busy");
    if (seq_pins.prog && !prog_q && busy_q) fail("prog raised while busy");
    if (seq_pins.erase && !erase_q && busy_q) fail("erase raised while busy");
    if (!seq_pins.suspend && suspend_q && busy_q) fail("suspend lowered while busy");
    if (seq_pins.prog && seq_pins.erase) fail("prog and erase together");
    if (seq_pins.erase_mass && !seq_pins.erase) fail("erase_mass without erase");
    if ((read_start || access_cont) && (applied || hv_event || hv_left > 0))
      fail("read during a pulse");
    if (access_cont && (m_addr != access_addr || m_margin != access_margin))
      fail("address or margin changed during a read");
    if (access_cont && !m_read && rst_n && rst_q) fail("read access cut short");
    if (applied && yield) fail("pulse applied while yielded");
    if (busy_q && (seq_pins.addr != seq_addr_q || seq_pins.wdata != seq_wdata_q ||
                   seq_pins.margin != seq_margin_q))
      fail("sequencer pins changed while busy");
    if (busy_q && prog_q && seq_pins.prog && (m_addr != m_addr_q || seq_pins.wdata != seq_wdata_q))
      fail("address or data changed during a program pulse");
    if (erase_q && !suspend_q && seq_pins.erase && !seq_pins.suspend && m_addr != m_addr_q)
      fail("address changed during an erase pulse");
    if (seq_pins.erase && suspend_q && !seq_pins.suspend && seq_pins.addr != erase_address)
      fail("erase resumed away from its address");

    // Reset: strobes low from the first edge, the rest held until busy is low
    if (!rst_q) begin
      if (seq_pins.read || seq_pins.prog || seq_pins.erase || seq_pins.erase_mass)
        fail("strobe high after a reset edge");
      if (busy_q && (seq_pins.suspend != suspend_q)) fail("suspend changed in reset while busy");
      if (!busy_q && (seq_pins.suspend || seq_pins.addr != '0 || seq_pins.wdata != '0 ||
                      seq_pins.margin != MARGIN_NORMAL))
        fail("pins not cleared in reset with busy low");
    end
  end

  // ---------------------------------------------------------------------------
  // Trace of test-channel operations
  // ---------------------------------------------------------------------------
  trace_t got_trace         [$];
  logic   pulse_open = 1'b0;
  int     splits = 0;
  int     suspends = 0;

  always @(posedge clk) begin
    automatic trace_t entry;
    if (read_start && !yield) begin
      pulse_open     = 1'b0;
      entry.kind     = TR_READ;
      entry.addr     = m_addr;
      entry.margin   = m_margin;
      entry.wdata    = '0;
      entry.mass     = 1'b0;
      entry.cycles   = 0;
      entry.segments = 0;
      entry.start    = cycle;
      got_trace.push_back(entry);
    end
    if (seq_pins.prog) begin
      if (!prog_q) begin
        if (pulse_open && got_trace[$].kind == TR_PROG) begin
          got_trace[$].segments++;
          splits++;
          if (got_trace[$].addr != seq_pins.addr || got_trace[$].wdata != seq_pins.wdata)
            fail("program pulse resumed with other address or data");
        end else begin
          entry.kind     = TR_PROG;
          entry.addr     = seq_pins.addr;
          entry.margin   = MARGIN_NORMAL;
          entry.wdata    = seq_pins.wdata;
          entry.mass     = 1'b0;
          entry.cycles   = 0;
          entry.segments = 1;
          entry.start    = cycle;
          got_trace.push_back(entry);
          pulse_open = 1'b1;
        end
      end
      got_trace[$].cycles++;
    end
    if (seq_pins.erase && !seq_pins.suspend) begin
      if (!(erase_q && !suspend_q)) begin
        if (pulse_open && got_trace[$].kind == TR_ERASE) begin
          got_trace[$].segments++;
          suspends++;
        end else begin
          entry.kind     = TR_ERASE;
          entry.addr     = seq_pins.addr;
          entry.margin   = MARGIN_NORMAL;
          entry.wdata    = '0;
          entry.mass     = seq_pins.erase_mass;
          entry.cycles   = 0;
          entry.segments = 1;
          entry.start    = cycle;
          got_trace.push_back(entry);
          pulse_open = 1'b1;
        end
      end
      got_trace[$].cycles++;
    end
  end

  // ---------------------------------------------------------------------------
  // Op queue (decoder side)
  // ---------------------------------------------------------------------------
  queue_op_t op_q                   [$];
  int        cmd_seen = 0;
  int        pops = 0;
  int        pops_while_blocked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_q.delete();
      op_valid <= 1'b0;
      start    <= 1'b0;
    end else begin
      start <= 1'b0;
      if (op_valid && op_ready) begin
        if (halt_mode && (diag_busy || halted || result_valid)) pops_while_blocked++;
        void'(op_q.pop_front());
        pops++;
      end
      if (abort) begin
        op_q.delete();
        op_valid <= 1'b0;
      end else if (cmd_req != cmd_seen) begin
        cmd_seen = cmd_req;
        start    <= 1'b1;
        op_valid <= 1'b0;
        op_q = stage_ops;
      end else if (op_valid && !op_ready) begin
        op_valid <= 1'b1;
      end else if (op_q.size() > 0 && $urandom_range(99) >= stall_rate) begin
        op_valid <= 1'b1;
        op       <= op_q[0];
      end else begin
        op_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Diagnosis side
  // ---------------------------------------------------------------------------
  result_t got_res        [$];
  longint  got_res_cycle  [$];
  int      diag_left = 0;
  int      halted_for = 0;
  int      halts = 0;

  function automatic logic raises_error(result_t r);
    case (r.kind)
      RES_READ:                               return r.rdata != r.expected;
      RES_PROGRAM, RES_ERASE, RES_OVER_ERASE: return r.fail;
      RES_TIMEOUT:                            return 1'b1;
      default:                                return 1'b0;
    endcase
  endfunction

  assign diag_busy = diag_left > 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      diag_left <= 0;
      halted    <= 1'b0;
    end else begin
      if (diag_left > 0) diag_left <= diag_left - 1;
      if (halted) begin
        halted_for++;
        if (halted_for >= continue_delay) halted <= 1'b0;
      end
      if (result_valid) begin
        got_res.push_back(result);
        got_res_cycle.push_back(cycle);
        diag_left <= 3;
        if (result.kind == RES_END) begin
          halted <= 1'b0;
        end else if (halt_mode && raises_error(result)) begin
          halted <= 1'b1;
          halted_for = 0;
          halts++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Functional read side (arbiter)
  // ---------------------------------------------------------------------------
  typedef enum int {
    ARB_IDLE,
    ARB_WAIT,
    ARB_READ
  } arb_state_e;

  arb_state_e arb_state = ARB_IDLE;
  int         arb_left = 0;
  int         arb_count = 0;
  longint     arb_raised = 0;
  int         arb_reads = 0;
  int         arb_worst = 0;
  logic       preempt_q = 1'b0;
  logic       yield_q = 1'b1;
  int         arb_pulse_done = 0;
  int         applied_run = 0;
  int         preempt_raises = 0;
  int         dropped_seen = 0;

  always @(posedge clk) begin
    preempt_q <= preempt;
    yield_q   <= yield;
    if (preempt && !preempt_q) preempt_raises++;
    if (yield_q && !yield && preempt_q && rst_n && rst_q) fail("yield dropped while preempt high");
    if (arb_read && !yield) fail("functional read without the grant");

    applied_run = applied ? applied_run + 1 : 0;
    if (!rst_n) begin
      preempt  <= 1'b0;
      arb_read <= 1'b0;
      arb_state = ARB_IDLE;
    end else begin
      case (arb_state)
        ARB_IDLE: begin
          if ((arb_rate > 0 && $urandom_range(
                  999
              ) < arb_rate) || (applied && arb_pulse_rate > 0 && $urandom_range(
                  999
              ) < arb_pulse_rate) || (arb_pulse_req != arb_pulse_done && applied_run == 3) ||
                  cycle + 1 == arb_directed) begin
            arb_pulse_done = arb_pulse_req;
            preempt <= 1'b1;
            arb_left   = $urandom_range(arb_keep_max, 1);
            arb_raised = cycle + 1;
            arb_state  = ARB_WAIT;
          end
        end
        ARB_WAIT: begin
          if (preempt && yield && !model_busy) begin
            if (check_latency) begin
              checks++;
              if (cycle + 1 - arb_raised > READ_LATENCY)
                fail($sformatf("functional read waited %0d cycles", cycle + 1 - arb_raised));
            end
            if (cycle + 1 - arb_raised > longint'(arb_worst))
              arb_worst = int'(cycle + 1 - arb_raised);
            arb_read <= 1'b1;
            arb_addr <= addr_t'($urandom_range(WORDS - 1));
            arb_count = 1;
            arb_state = ARB_READ;
          end
        end
        default: begin
          if (arb_count == T_ACC) begin
            checks++;
            if (rdata_q != arb_expected) fail("functional read data");
            arb_read <= 1'b0;
            arb_reads++;
            arb_left--;
            if (arb_left > 0) begin
              arb_raised = cycle + 1;
              arb_state  = ARB_WAIT;
            end else begin
              preempt <= 1'b0;
              arb_state = ARB_IDLE;
            end
          end else begin
            arb_count++;
          end
        end
      endcase
    end
  end

  // Where each functional read request lands
  typedef enum int {
    HIT_READ,
    HIT_SWEEP,
    HIT_PROGRAM,
    HIT_SOFT,
    HIT_ERASE,
    HIT_RECOVERY,
    HIT_KINDS
  } hit_e;

  int hits[HIT_KINDS];

  always @(posedge clk) begin
    automatic trace_t last_read;
    if (preempt && !preempt_q && !yield) begin
      last_read.margin = MARGIN_NORMAL;
      last_read.addr   = '0;
      for (int i = got_trace.size() - 1; i >= 0; i--) begin
        if (got_trace[i].kind == TR_READ) begin
          last_read = got_trace[i];
          break;
        end
      end
      if (seq_pins.read && seq_pins.margin >= MARGIN_ERASE_VERIFY) hits[HIT_SWEEP]++;
      else if (seq_pins.read) hits[HIT_READ]++;
      else if (seq_pins.prog && last_read.margin == MARGIN_OVER_ERASE &&
               last_read.addr == seq_pins.addr)
        hits[HIT_SOFT]++;
      else if (seq_pins.prog) hits[HIT_PROGRAM]++;
      else if (seq_pins.erase && !seq_pins.suspend) hits[HIT_ERASE]++;
      else if (model_busy) hits[HIT_RECOVERY]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Same cell rules as the macro model, counted in whole pulses
  data_t   ref_prog  [  WORDS];
  int      ref_pcnt  [  WORDS] [DATA_W];
  int      ref_ecnt  [SECTORS];
  logic    ref_erased[  WORDS];
  data_t   ref_oe    [  WORDS];
  int      ref_scnt  [  WORDS];
  result_t exp_res   [      $];
  trace_t  exp_trace [      $];

  task automatic ref_load();
    for (int w = 0; w < words; w++) begin
      ref_prog[w]   = ~cfg_content[w];
      ref_erased[w] = 1'b0;
      ref_oe[w]     = '0;
      ref_scnt[w]   = 0;
      for (int b = 0; b < data_bits; b++) ref_pcnt[w][b] = 0;
    end
    for (int s = 0; s < sectors; s++) ref_ecnt[s] = 0;
  endtask

  function automatic data_t ref_read(int a, margin_e margin);
    case (margin)
      MARGIN_ERASE_VERIFY:
      return ref_erased[a] ? ONES : (~ref_prog[a] & ~(data_t'(1) << (a % DATA_W)));
      MARGIN_OVER_ERASE: return ~ref_oe[a];
      default: return ~ref_prog[a];
    endcase
  endfunction

  function automatic trace_t trace_entry(trace_kind_e kind, addr_t addr, margin_e margin,
                                         data_t wdata, logic mass, int cycles);
    trace_t entry;
    entry.kind     = kind;
    entry.addr     = addr;
    entry.margin   = margin;
    entry.wdata    = wdata;
    entry.mass     = mass;
    entry.cycles   = cycles;
    entry.segments = 1;
    entry.start    = 0;
    entry.optional = 1'b0;
    return entry;
  endfunction

  // A sweep read already issued behind a failing word. It is dropped, and a
  // preempt at its issue edge can leave it out.
  function automatic void ref_dropped_read(int a, margin_e margin);
    trace_t entry;
    entry = trace_entry(TR_READ, addr_t'(a), margin, '0, 1'b0, 0);
    entry.optional = 1'b1;
    exp_trace.push_back(entry);
  endfunction

  function automatic result_t make_res(result_kind_e kind, logic failed, addr_t addr,
                                       logic [1:0] op_index, int pulses, data_t rdata,
                                       data_t expected, end_code_e code);
    result_t r;
    r.kind     = kind;
    r.fail     = failed;
    r.addr     = addr;
    r.op_index = op_index;
    r.pulses   = pulse_count_t'(pulses);
    r.rdata    = rdata;
    r.expected = expected;
    r.end_code = code;
    return r;
  endfunction

  function automatic data_t ref_sense(int a, margin_e margin);
    exp_trace.push_back(trace_entry(TR_READ, addr_t'(a), margin, '0, 1'b0, 0));
    return ref_read(a, margin);
  endfunction

  function automatic void ref_prog_pulse(int a, data_t wdata, int width);
    exp_trace.push_back(trace_entry(TR_PROG, addr_t'(a), MARGIN_NORMAL, wdata, 1'b0, width));
    if (ref_oe[a] != '0) begin
      if ((~wdata & ref_oe[a]) != '0) begin
        ref_scnt[a]++;
        if (ref_scnt[a] >= cfg_soft_need[a]) ref_oe[a] = '0;
      end
    end else begin
      for (int b = 0; b < data_bits; b++) begin
        if (!wdata[b]) begin
          ref_pcnt[a][b]++;
          if (ref_pcnt[a][b] >= cfg_prog_need[a][b] && !ref_prog[a][b]) begin
            ref_prog[a][b] = 1'b1;
            ref_erased[a]  = 1'b0;
          end
        end
      end
    end
  endfunction

  function automatic void ref_erase_pulse(addr_t addr, logic mass);
    int a;
    exp_trace.push_back(trace_entry(TR_ERASE, addr, MARGIN_NORMAL, '0, mass, erase_cycles()));
    for (int s = 0; s < sectors; s++) begin
      if (mass || s == (int'(addr) >> OFFSET_BITS)) begin
        ref_ecnt[s]++;
        for (int o = 0; o < sector_words; o++) begin
          a = s * SECTOR_WORDS + o;
          if (!ref_erased[a] && ref_ecnt[s] >= cfg_erase_need[a]) begin
            ref_erased[a] = 1'b1;
            ref_prog[a]   = '0;
            ref_oe[a]     = cfg_oe_mask[a];
            ref_scnt[a]   = 0;
            for (int b = 0; b < data_bits; b++) ref_pcnt[a][b] = 0;
          end
        end
      end
    end
  endfunction

  function automatic void ref_op(queue_op_t o);
    data_t rd;
    data_t wdata;
    int    pulses;
    int    first;
    int    count;
    int    a;
    int    word;
    case (o.kind)
      QOP_READ: begin
        rd = ref_sense(int'(o.addr), MARGIN_NORMAL);
        exp_res.push_back(make_res(RES_READ, 1'b0, o.addr, o.op_index, 0, rd, o.data, END_OK));
      end

      QOP_PROGRAM: begin
        pulses = 0;
        wdata  = o.data;
        forever begin
          ref_prog_pulse(int'(o.addr), wdata, prog_cycles());
          pulses++;
          rd = ref_sense(int'(o.addr), MARGIN_PROGRAM_VERIFY);
          if ((~o.data & rd) == '0) begin
            exp_res.push_back(make_res(
                              RES_PROGRAM, 1'b0, o.addr, o.op_index, pulses, rd, o.data, END_OK));
            break;
          end
          if (pulses >= eff(int'(prog_max))) begin
            exp_res.push_back(make_res(
                              RES_PROGRAM, 1'b1, o.addr, o.op_index, pulses, rd, o.data, END_OK));
            break;
          end
          wdata = o.data | ~rd;
        end
      end

      QOP_ERASE: begin
        first  = o.mass ? 0 : int'(o.addr) & ~(SECTOR_WORDS - 1);
        count  = o.mass ? WORDS : SECTOR_WORDS;
        pulses = 0;
        word   = 0;
        ref_erase_pulse(o.addr, o.mass);
        pulses++;
        while (word < count) begin
          rd = ref_sense(first + word, MARGIN_ERASE_VERIFY);
          if (rd != ONES) begin
            if (word + 1 < count) ref_dropped_read(first + word + 1, MARGIN_ERASE_VERIFY);
            else ref_dropped_read(first, MARGIN_OVER_ERASE);
          end
          if (rd == ONES) begin
            word++;
          end else if (pulses < eff(int'(erase_max))) begin
            ref_erase_pulse(o.addr, o.mass);
            pulses++;
          end else begin
            exp_res.push_back(
                make_res(
                RES_ERASE, 1'b1, addr_t'(first + word), o.op_index, pulses, rd, ONES, END_OK));
            return;
          end
        end
        for (word = 0; word < count; word++) begin
          a  = first + word;
          rd = ref_sense(a, MARGIN_OVER_ERASE);
          if (rd != ONES && word + 1 < count) ref_dropped_read(a + 1, MARGIN_OVER_ERASE);
          if (rd != ONES) begin
            exp_res.push_back(make_res(
                              RES_REPAIRED, 1'b0, addr_t'(a), o.op_index, 0, rd, ONES, END_OK));
            pulses = 0;
            forever begin
              ref_prog_pulse(a, rd, soft_cycles());
              pulses++;
              rd = ref_sense(a, MARGIN_OVER_ERASE);
              if (rd == ONES) break;
              if (pulses >= eff(int'(soft_max))) begin
                exp_res.push_back(
                    make_res(RES_OVER_ERASE, 1'b1, addr_t'(a), o.op_index, pulses, rd, ONES, END_OK
                    ));
                break;
              end
            end
          end
        end
      end

      default: begin
        exp_res.push_back(make_res(RES_END, 1'b0, '0, '0, 0, '0, '0, o.end_code));
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  function automatic queue_op_t make_op(qop_kind_e kind, int a, data_t data, int index = 0,
                                        logic mass = 1'b0, end_code_e code = END_OK);
    queue_op_t o;
    o.kind     = kind;
    o.addr     = addr_t'(a);
    o.data     = data;
    o.mass     = mass;
    o.op_index = 2'(index);
    o.end_code = code;
    return o;
  endfunction

  function automatic data_t random_word();
    return data_t'({$urandom(), $urandom(), $urandom()});
  endfunction

  task automatic clear_config();
    for (int w = 0; w < words; w++) begin
      cfg_content[w]    = ONES;
      cfg_erase_need[w] = 1;
      cfg_oe_mask[w]    = '0;
      cfg_soft_need[w]  = 1;
      for (int b = 0; b < data_bits; b++) cfg_prog_need[w][b] = 1;
    end
  endtask

  task automatic load_model();
    model_load_req++;
    ref_load();
    @(posedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_dut(int count);
    rst_n <= 1'b0;
    wait_cycles(count);
    rst_n <= 1'b1;
  endtask

  // Runs one command and waits for its end record
  task automatic run_command(queue_op_t ops[$], int limit = 100000);
    int ends;
    ends = 0;
    foreach (got_res[i]) if (got_res[i].kind == RES_END) ends++;
    stage_ops = ops;
    cmd_req++;
    for (int i = 0; i < limit; i++) begin
      @(posedge clk);
      if (got_res.size() > 0 && got_res[$].kind == RES_END) begin
        int now_ends;
        now_ends = 0;
        foreach (got_res[k]) if (got_res[k].kind == RES_END) now_ends++;
        if (now_ends > ends) return;
      end
    end
    fail("command did not end");
  endtask

  task automatic expect_command(queue_op_t ops[$]);
    foreach (ops[i]) ref_op(ops[i]);
  endtask

  function automatic string res_text(result_t r);
    return $sformatf(
        "kind %0d fail %0d addr %0h idx %0d pulses %0d rdata %h exp %h end %0d",
        r.kind,
        r.fail,
        r.addr,
        r.op_index,
        r.pulses,
        r.rdata,
        r.expected,
        r.end_code
    );
  endfunction

  task automatic compare_results();
    checks++;
    if (got_res.size() != exp_res.size())
      fail($sformatf("%0d records, expected %0d", got_res.size(), exp_res.size()));
    foreach (exp_res[i]) begin
      result_t g;
      result_t e;
      g = got_res[i];
      e = exp_res[i];
      checks++;
      if (e.kind == RES_END) begin
        if (g.kind != RES_END || g.end_code != e.end_code)
          fail($sformatf("record %0d: got %s, expected %s", i, res_text(g), res_text(e)));
      end else if (g != e) begin
        fail($sformatf("record %0d: got %s, expected %s", i, res_text(g), res_text(e)));
      end
    end
  endtask

  function automatic string trace_text(trace_t t);
    return $sformatf(
        "kind %0d addr %0h margin %0d wdata %h mass %0d cycles %0d",
        t.kind,
        t.addr,
        t.margin,
        t.wdata,
        t.mass,
        t.cycles
    );
  endfunction

  function automatic logic trace_match(trace_t g, trace_t e);
    return g.kind == e.kind && g.addr == e.addr && g.margin == e.margin && g.wdata == e.wdata &&
        g.mass == e.mass && g.cycles == e.cycles;
  endfunction

  // Optional entries are matched when present, and are required when no
  // preempt was seen
  task automatic compare_trace();
    int g;
    int optional_seen;
    g = 0;
    optional_seen = 0;
    foreach (exp_trace[i]) begin
      checks++;
      if (g < got_trace.size() && trace_match(got_trace[g], exp_trace[i])) begin
        if (exp_trace[i].optional) optional_seen++;
        g++;
      end else if (!exp_trace[i].optional || preempt_raises == 0) begin
        if (g >= got_trace.size())
          fail($sformatf("%0d macro operations, expected more", got_trace.size()));
        fail($sformatf(
             "operation %0d: got %s, expected %s",
             g,
             trace_text(
                 got_trace[g]
             ),
             trace_text(
                 exp_trace[i]
             )
             ));
      end
    end
    checks++;
    if (g != got_trace.size())
      fail($sformatf("%0d macro operations, %0d expected", got_trace.size(), g));
    dropped_seen = optional_seen;
    $display("  %0d macro operations, %0d dropped sweep reads", g, optional_seen);
  endtask

  function automatic logic sweep_margin(margin_e margin);
    return margin == MARGIN_ERASE_VERIFY || margin == MARGIN_OVER_ERASE;
  endfunction

  // Reads of an element and of a sweep start exactly T_ACC apart. After a
  // word that decides the next step (program verify, soft-program recheck,
  // last sweep word, dropped sweep read) the next read may come a cycle later.
  task automatic check_back_to_back(int from);
    longint gap;
    logic   strict;
    for (int i = from + 1; i < got_trace.size(); i++) begin
      if (got_trace[i].kind == TR_READ && got_trace[i-1].kind == TR_READ) begin
        gap = got_trace[i].start - got_trace[i-1].start;
        checks++;
        strict = (got_trace[i-1].margin == MARGIN_NORMAL && got_trace[i].margin == MARGIN_NORMAL) ||
            (sweep_margin(got_trace[i-1].margin) && sweep_margin(got_trace[i].margin) &&
            !(got_trace[i-1].margin == MARGIN_OVER_ERASE && i >= 2 &&
              got_trace[i-2].kind == TR_PROG));
        if (strict ? (gap != longint'(T_ACC)) : (gap < longint'(T_ACC) || gap > longint'(T_ACC + 1)))
          fail($sformatf("reads %0d and %0d start %0d cycles apart", i - 1, i, gap));
      end
    end
  endtask

  task automatic set_widths(int pw, int sw, int ew, int ep);
    prog_width     <= width_t'(pw);
    soft_width     <= width_t'(sw);
    erase_width    <= width_t'(ew);
    erase_prescale <= width_t'(ep);
    @(posedge clk);
  endtask

  task automatic set_max(int pm, int em, int sm);
    prog_max  <= pulse_count_t'(pm);
    erase_max <= pulse_count_t'(em);
    soft_max  <= pulse_count_t'(sm);
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "tests_flash_sequencer.svh"

  initial begin
    string test;
    rst_n          = 1'b0;
    abort          = 1'b0;
    halt_mode      = 1'b0;
    prog_width     = 16'd6;
    soft_width     = 16'd4;
    erase_width    = 16'd3;
    erase_prescale = 16'd1;
    prog_max       = 4'd8;
    erase_max      = 4'd8;
    soft_max       = 4'd4;
    arb_addr       = '0;
    clear_config();
    if (!$value$plusargs("TEST=%s", test)) test = "read_back_to_back";
    wait_cycles(3);
    load_model();
    rst_n <= 1'b1;
    wait_cycles(2);
    run_test(test);
    check_that(pops_while_blocked == 0, "op taken while diagnosis was busy or halted");
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

  // Kept last, so that the random streams of the processes above do not move
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic result_taken;

  assign result_taken = rst_n && result_valid && !diag_busy;

  cover_program_pass_one :
  cover property (@(posedge clk) result_taken && result.kind == RES_PROGRAM && !result.fail &&
                  result.pulses == 1);
  cover_program_pass_several :
  cover property (@(posedge clk) result_taken && result.kind == RES_PROGRAM && !result.fail &&
                  result.pulses > 1);
  cover_program_exhausted :
  cover property (@(posedge clk) result_taken && result.kind == RES_PROGRAM && result.fail);
  cover_erase_exhausted :
  cover property (@(posedge clk) result_taken && result.kind == RES_ERASE && result.fail);
  cover_over_erase_repaired :
  cover property (@(posedge clk) result_taken && result.kind == RES_REPAIRED);
  cover_over_erase_exhausted :
  cover property (@(posedge clk) result_taken && result.kind == RES_OVER_ERASE && result.fail);

  // Sweep reads around each erase pulse
  addr_t sweep_last_addr;
  addr_t sweep_resume_addr;
  int    sweep_reads = 0;
  int    sweep_reads_before = 0;
  logic  sweep_first = 1'b0;
  logic  sweep_read;
  logic  erase_rise;

  assign sweep_read = rst_n && read_start && !yield && m_margin == MARGIN_ERASE_VERIFY;
  assign erase_rise = rst_n && seq_pins.erase && !erase_q;

  always @(posedge clk) begin
    if (erase_rise) begin
      sweep_resume_addr  <= sweep_last_addr;
      sweep_reads_before <= sweep_reads;
      sweep_reads        <= 0;
      sweep_first        <= 1'b1;
    end else if (sweep_read) begin
      sweep_last_addr <= m_addr;
      sweep_reads     <= sweep_reads + 1;
      sweep_first     <= 1'b0;
    end
  end

  // A sweep that passed at least one word and then resumes at its last read
  cover_erase_resume_at_fail :
  cover property (@(posedge clk) sweep_read && sweep_first && sweep_reads_before > 1 &&
                  m_addr == sweep_resume_addr);

endmodule
