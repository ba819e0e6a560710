// =============================================================================
// zmb_flash_sequencer_formal.sv: macro protocol and progress proofs
// =============================================================================

module zmb_flash_sequencer_formal
  import zmb_pkg::*;
#(
    parameter int SECTOR_BITS    = 1,
    parameter int ROW_BITS       = 1,
    parameter int COL_BITS       = 1,
    parameter int T_ACC          = 2,
    parameter int WATCHDOG_LIMIT = 4,
    parameter int T_HV           = 2,
    parameter int PROGRESS_LIMIT = 64,
    parameter int WIDTH_MAX      = 2,
    parameter int PRESCALE_MAX   = 1,
    parameter bit CHECK_PROTOCOL = 1'b1,
    parameter bit CHECK_PROGRESS = 1'b1
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_op_valid,
    input queue_op_t    i_op,
    input width_t       i_prog_width,
    input width_t       i_soft_width,
    input width_t       i_erase_width,
    input width_t       i_erase_prescale,
    input pulse_count_t i_prog_max,
    input pulse_count_t i_erase_max,
    input pulse_count_t i_soft_max,
    input logic         i_halt_mode,
    input logic         i_start,
    input logic         i_abort,
    input logic         i_diag_busy,
    input logic         i_halted,
    input flash_rsp_t   i_flash,
    input logic         i_preempt
);

  localparam int WORD_BITS = SECTOR_BITS + ROW_BITS + COL_BITS;
  localparam int AGE_W = $clog2(T_ACC + 1);
  localparam int HV_W = $clog2(T_HV + 1);
  localparam int WAIT_W = $clog2(PROGRESS_LIMIT + 2);

  // ---------------------------------------------------------------------------
  // Small configuration
  // ---------------------------------------------------------------------------
  localparam pulse_count_t PULSES_MAX = 4'd2;
  localparam pulse_count_t SOFT_PULSES_MAX = 4'd1;

  logic       op_ready;
  logic       result_valid;
  result_t    result;
  flash_req_t flash;
  logic       yield;
  logic       busy;

  zmb_flash_sequencer #(
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_op_valid      (i_op_valid),
      .i_op            (i_op),
      .o_op_ready      (op_ready),
      .i_prog_width    (i_prog_width),
      .i_soft_width    (i_soft_width),
      .i_erase_width   (i_erase_width),
      .i_erase_prescale(i_erase_prescale),
      .i_prog_max      (i_prog_max),
      .i_erase_max     (i_erase_max),
      .i_soft_max      (i_soft_max),
      .i_halt_mode     (i_halt_mode),
      .i_start         (i_start),
      .i_abort         (i_abort),
      .i_diag_busy     (i_diag_busy),
      .i_halted        (i_halted),
      .o_result_valid  (result_valid),
      .o_result        (result),
      .o_flash         (flash),
      .i_flash         (i_flash),
      .i_preempt       (i_preempt),
      .o_yield         (yield),
      .o_busy          (busy)
  );

  // ---------------------------------------------------------------------------
  // Reset at the first cycle
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;
  logic past_reset_r;
  logic check;

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    past_reset_r <= !i_rst_n;
  end

  assign check = started_r && i_rst_n;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic       pulse;
  logic       past_busy_r;
  logic       past_yield_r;
  logic       past_preempt_r;
  logic       past_timeout_r;
  flash_req_t past_flash_r;

  assign pulse = flash.prog || (flash.erase && !flash.suspend);

  always_ff @(posedge i_clk) begin
    past_busy_r    <= i_flash.busy;
    past_yield_r   <= yield;
    past_preempt_r <= i_preempt;
    past_timeout_r <= u_dut.timeout;
    past_flash_r   <= flash;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The macro is idle at power-up and busy in every cycle of a pulse. Busy
  // only rises with a pulse or when a suspended erase is lowered, and may
  // then stay high for any time. The arbiter raises no preempt in reset, and
  // the decoder keeps addresses inside the geometry.
  logic erase_dropped;

  assign erase_dropped = past_flash_r.erase && past_flash_r.suspend && !flash.erase;

  assume property (@(posedge i_clk) started_r || !i_flash.busy);

  assume property (@(posedge i_clk) !pulse || i_flash.busy);

  assume property (@(posedge i_clk)
    !started_r || !i_flash.busy || pulse || past_busy_r || erase_dropped);

  assume property (@(posedge i_clk) i_rst_n || !i_preempt);

  assume property (@(posedge i_clk) (i_op.addr >> WORD_BITS) == '0);

  assume property (@(posedge i_clk)
    i_prog_width <= width_t'(WIDTH_MAX) && i_soft_width <= width_t'(WIDTH_MAX) &&
      i_erase_width <= width_t'(WIDTH_MAX) && i_erase_prescale <= width_t'(PRESCALE_MAX));

  assume property (@(posedge i_clk)
    i_prog_max <= PULSES_MAX && i_erase_max <= PULSES_MAX && i_soft_max <= SOFT_PULSES_MAX);

  // ---------------------------------------------------------------------------
  // Access tracking as the macro sees it
  // ---------------------------------------------------------------------------
  // An access begins where read rises, or where read is still high T_ACC
  // cycles after the last start.
  logic [AGE_W-1:0] age_r;
  logic             access_begins;
  logic [AGE_W-1:0] age;
  logic             read_held_r;

  assign access_begins = flash.read && (!past_flash_r.read || age_r == AGE_W'(T_ACC));
  assign age = access_begins ? '0 : age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r       <= '0;
      read_held_r <= 1'b0;
    end else begin
      age_r       <= (age == AGE_W'(T_ACC)) ? age : age + 1'b1;
      read_held_r <= flash.read && age < AGE_W'(T_ACC - 1);
    end
  end

  if (CHECK_PROTOCOL) begin : gen_protocol
    // -------------------------------------------------------------------------
    // One macro operation at a time
    // -------------------------------------------------------------------------
    one_operation :
    assert property (@(posedge i_clk) !check || (!(flash.read && pulse) && !(flash.prog && flash.erase)));

    read_not_after_busy :
    assert property (@(posedge i_clk) !check || !access_begins || !past_busy_r);

    program_not_after_busy :
    assert property (@(posedge i_clk) !check || !flash.prog || past_flash_r.prog || !past_busy_r);

    erase_not_after_busy :
    assert property (@(posedge i_clk)
      !check || !flash.erase || (past_flash_r.erase && (flash.suspend || !past_flash_r.suspend)) ||
        !past_busy_r);

    yield_means_free :
    assert property (@(posedge i_clk)
      !check || !yield || (!flash.read && !flash.prog && (!flash.erase || flash.suspend)));

    grant_held :
    assert property (@(posedge i_clk)
      !check || past_reset_r || !past_yield_r || !past_preempt_r || yield);

    parked_erase_kept_for_port :
    assert property (@(posedge i_clk)
      !check || past_reset_r || past_timeout_r || !past_preempt_r || !past_flash_r.erase ||
        !past_flash_r.suspend || flash.erase);

    // -------------------------------------------------------------------------
    // Pin hold
    // -------------------------------------------------------------------------
    // The arbiter relies on the test pins holding while the grant is out, so
    // the address and margin are also checked whenever yield is high.
    pins_stable_after_busy :
    assert property (@(posedge i_clk)
      !started_r || !past_busy_r ||
        (flash.addr == past_flash_r.addr && flash.wdata == past_flash_r.wdata &&
         flash.margin == past_flash_r.margin));

    pins_stable_while_yielded :
    assert property (@(posedge i_clk)
      !check || past_reset_r || !yield ||
        (flash.addr == past_flash_r.addr && flash.margin == past_flash_r.margin));

    read_held_for_access :
    assert property (@(posedge i_clk)
      !check || past_reset_r || !read_held_r ||
        (flash.read && flash.addr == past_flash_r.addr && flash.margin == past_flash_r.margin));
  end

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // An op taken from the queue must leave room for the next one within
  // PROGRESS_LIMIT cycles, in continue mode with no preempt or abort, while
  // busy keeps to T_HV cycles of recovery after a pulse. Tracking stops when
  // any of these is broken.
  logic [  HV_W-1:0] recovery_r;
  logic              busy_regular;
  logic              fair;
  logic              tracking_r;
  logic [WAIT_W-1:0] waited_r;

  always_ff @(posedge i_clk) begin
    if (pulse || erase_dropped) begin
      recovery_r <= HV_W'(T_HV);
    end else if (recovery_r != '0) begin
      recovery_r <= recovery_r - 1'b1;
    end
  end

  assign busy_regular = !i_flash.busy || pulse || recovery_r != '0;
  assign fair = busy_regular && !i_preempt && !i_abort && !i_halt_mode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fair) begin
      tracking_r <= 1'b0;
      waited_r   <= '0;
    end else if (op_ready) begin
      tracking_r <= i_op_valid;
      waited_r   <= '0;
    end else if (tracking_r) begin
      waited_r <= waited_r + 1'b1;
    end
  end

  if (CHECK_PROGRESS) begin : gen_progress
    op_finishes_in_bound :
    assert property (@(posedge i_clk) !check || waited_r <= WAIT_W'(PROGRESS_LIMIT));

    // -------------------------------------------------------------------------
    // Strengthening invariants
    // -------------------------------------------------------------------------
    // Induction also starts from unreachable states, such as a stalled pulse
    // or a pulse count past its maximum. These facts rule them out, and are
    // proved along with the bound.
    localparam logic [2:0] STATE_WAIT = 3'd1;
    localparam logic [2:0] STATE_PULSE = 3'd4;
    localparam logic [2:0] PHASE_ERASE = 3'd2;
    localparam logic [2:0] PHASE_SOFT = 3'd4;
    localparam logic [2:0] PHASE_LAST = 3'd4;
    localparam logic [1:0] ACTION_PULSE = 2'd1;
    localparam logic [1:0] ACTION_RESUME = 2'd2;

    logic pulse_due;

    assign pulse_due = u_dut.state_r == STATE_WAIT && u_dut.action_r == ACTION_PULSE;

    program_only_in_pulse :
    assert property (@(posedge i_clk)
      !check || !u_dut.u_pins.prog_r || u_dut.state_r == STATE_PULSE);

    erase_only_in_pulse_or_parked :
    assert property (@(posedge i_clk)
      !check || !u_dut.u_pins.erase_r ||
        (u_dut.u_verify.phase_r == PHASE_ERASE &&
         (u_dut.state_r == STATE_PULSE ||
          (u_dut.state_r == STATE_WAIT && u_dut.action_r == ACTION_RESUME &&
           u_dut.u_pins.suspend_r))));

    pulse_stops_only_for_preempt :
    assert property (@(posedge i_clk)
      !check || u_dut.state_r != STATE_PULSE || pulse || u_dut.preempt_r);

    next_pulse_below_maximum :
    assert property (@(posedge i_clk)
      !check || !pulse_due ||
        (u_dut.u_verify.phase_r == PHASE_SOFT ? u_dut.u_verify.soft_r < SOFT_PULSES_MAX :
                                                u_dut.u_verify.pulses_r < PULSES_MAX));

    pulse_counts_within_maxima :
    assert property (@(posedge i_clk)
      !check ||
        (u_dut.u_verify.pulses_r <= PULSES_MAX && u_dut.u_verify.soft_r <= SOFT_PULSES_MAX));

    timer_within_widths :
    assert property (@(posedge i_clk)
      !check || (u_dut.u_pulse_timer.ticks_left_r < width_t'(WIDTH_MAX) &&
                 u_dut.u_pulse_timer.prescale_r <= width_t'(PRESCALE_MAX) &&
                 u_dut.u_pulse_timer.cycles_left_r <= u_dut.u_pulse_timer.prescale_r));

    codes_valid :
    assert property (@(posedge i_clk)
      !check || (u_dut.u_verify.phase_r <= PHASE_LAST &&
                 u_dut.u_verify.check_phase_r <= PHASE_LAST && u_dut.action_r <= ACTION_RESUME));
  end

endmodule
