// =============================================================================
// zmb_flash_sequencer.sv: flash operation sequencer
// =============================================================================

module zmb_flash_sequencer
  import zmb_pkg::*;
#(
    parameter int SECTOR_BITS    = 6,
    parameter int ROW_BITS       = 7,
    parameter int COL_BITS       = 4,
    parameter int T_ACC          = 2,
    parameter int WATCHDOG_LIMIT = 1024
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_op_valid,
    input  queue_op_t    i_op,
    output logic         o_op_ready,
    input  width_t       i_prog_width,
    input  width_t       i_soft_width,
    input  width_t       i_erase_width,
    input  width_t       i_erase_prescale,
    input  pulse_count_t i_prog_max,
    input  pulse_count_t i_erase_max,
    input  pulse_count_t i_soft_max,
    input  logic         i_halt_mode,
    input  logic         i_start,
    input  logic         i_abort,
    input  logic         i_diag_busy,
    input  logic         i_halted,
    output logic         o_result_valid,
    output result_t      o_result,
    output flash_req_t   o_flash,
    input  flash_rsp_t   i_flash,
    input  logic         i_preempt,
    output logic         o_yield,
    output logic         o_busy
);

  // ---------------------------------------------------------------------------
  // Parameters and types
  // ---------------------------------------------------------------------------
  localparam int WATCHDOG_W = $clog2(WATCHDOG_LIMIT + 1);

  localparam logic [WATCHDOG_W-1:0] WATCHDOG_LAST = WATCHDOG_W'(WATCHDOG_LIMIT - 1);

  typedef enum logic [2:0] {
    S_IDLE    = 3'd0,
    S_WAIT    = 3'd1,
    S_READ    = 3'd2,
    S_CHECK   = 3'd3,
    S_PULSE   = 3'd4,
    S_END     = 3'd5,
    S_ABORT   = 3'd6,
    S_TIMEOUT = 3'd7
  } state_e;

  typedef enum logic [1:0] {
    ACT_READ   = 2'd0,
    ACT_PULSE  = 2'd1,
    ACT_RESUME = 2'd2
  } action_e;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  state_e                       state_r;
  state_e                       state_nxt;
  action_e                      action_r;
  action_e                      action_nxt;
  logic        [WATCHDOG_W-1:0] watchdog_r;
  logic        [WATCHDOG_W-1:0] watchdog_nxt;
  logic                         element_r;
  logic                         element_nxt;
  logic                         abort_r;
  logic                         abort_nxt;
  logic                         preempt_r;
  logic                         yield_r;
  logic                         yield_nxt;
  // The grant follows the live preempt through the last mux only
  logic                         yield_live;

  // ---------------------------------------------------------------------------
  // Op datapath and pin side
  // ---------------------------------------------------------------------------
  seq_step_t                    step;
  seq_strobe_e                  strobe;
  seq_strobe_e                  pulse_strobe;
  seq_phase_e                   op_phase;
  logic                         op_done;
  logic                         again;
  logic                         check_read;
  logic                         read_ahead;
  logic                         discard;
  logic                         held_fail;
  addr_t                        pin_addr;
  data_t                        pin_wdata;
  margin_e                      pin_margin;
  logic                         pin_mass;
  logic                         result_valid;
  result_t                      result_record;
  flash_req_t                   pins;
  logic                         access_last;
  logic                         read_held;

  zmb_flash_verify #(
      .SECTOR_BITS(SECTOR_BITS),
      .ROW_BITS   (ROW_BITS),
      .COL_BITS   (COL_BITS)
  ) u_verify (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_op          (i_op),
      .i_step        (step),
      .i_prog_max    (i_prog_max),
      .i_erase_max   (i_erase_max),
      .i_soft_max    (i_soft_max),
      .i_rdata       (i_flash.rdata),
      .i_busy        (i_flash.busy),
      .i_read        (pins.read),
      .i_access_last (access_last),
      .i_held        (read_held),
      .o_phase       (op_phase),
      .o_op_done     (op_done),
      .o_again       (again),
      .o_next_read   (check_read),
      .o_read_ahead  (read_ahead),
      .o_discard     (discard),
      .o_held_fail   (held_fail),
      .o_addr        (pin_addr),
      .o_wdata       (pin_wdata),
      .o_margin      (pin_margin),
      .o_mass        (pin_mass),
      .o_result_valid(result_valid),
      .o_result      (result_record)
  );

  zmb_flash_pins #(
      .T_ACC(T_ACC)
  ) u_pins (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_strobe     (strobe),
      .i_addr       (pin_addr),
      .i_wdata      (pin_wdata),
      .i_margin     (pin_margin),
      .i_mass       (pin_mass),
      .i_preempt    (i_preempt),
      .i_busy       (i_flash.busy),
      .o_flash      (pins),
      .o_access_last(access_last),
      .o_held       (read_held)
  );

  // ---------------------------------------------------------------------------
  // Status of the current access
  // ---------------------------------------------------------------------------
  logic   busy;
  logic   aborting;
  logic   gate_open;
  logic   pulse_on;
  logic   timer_load;
  logic   timer_last;
  width_t timer_width;
  width_t timer_prescale;
  logic   op_ready;
  logic   take_op;

  assign busy = i_flash.busy;
  assign aborting = abort_r || (i_abort && element_r);
  assign gate_open = !i_halt_mode || (!i_diag_busy && !i_halted && !result_valid);
  assign pulse_on = pins.prog || (pins.erase && !pins.suspend);
  assign pulse_strobe = (op_phase == PH_ERASE) ? STROBE_ERASE : STROBE_PROGRAM;

  // Op hand-over at the end of a read is only used in continue mode, because
  // in halt mode the record of the finishing op has to reach diagnosis first.
  // Without an element the queue is drained, so ops left behind by a timeout
  // never reach the next command.
  always_comb begin
    case (state_r)
      S_IDLE: op_ready = element_r ? (!aborting && gate_open) : !i_start;
      S_READ:
      op_ready = access_last && (op_phase == PH_READ) && !aborting && element_r && !i_halt_mode;
      S_CHECK: op_ready = op_done && !aborting && element_r && !i_halt_mode;
      default: op_ready = 1'b0;
    endcase
  end

  assign take_op    = op_ready && i_op_valid;
  assign o_op_ready = op_ready;

  // ---------------------------------------------------------------------------
  // Pulse timer
  // ---------------------------------------------------------------------------
  always_comb begin
    case (op_phase)
      PH_ERASE: begin
        timer_width    = i_erase_width;
        timer_prescale = i_erase_prescale;
      end
      PH_SOFT: begin
        timer_width    = i_soft_width;
        timer_prescale = '0;
      end
      default: begin
        timer_width    = i_prog_width;
        timer_prescale = '0;
      end
    endcase
  end

  // Reloaded in every cycle of a wait for a new pulse, so the load does not
  // depend on busy or on the preempt
  assign timer_load = (state_r == S_WAIT) && (action_r == ACT_PULSE);

  zmb_pulse_timer u_pulse_timer (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (timer_load),
      .i_width   (timer_width),
      .i_prescale(timer_prescale),
      .i_count   (pulse_on),
      .o_last    (timer_last)
  );

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  logic enter_wait;
  logic next_read;
  logic load_op;
  logic timeout;

  always_comb begin
    state_nxt    = state_r;
    action_nxt   = action_r;
    watchdog_nxt = watchdog_r;
    element_nxt  = element_r;
    abort_nxt    = aborting;
    step         = '0;
    strobe       = STROBE_HOLD;
    yield_nxt    = yield_r;
    yield_live   = 1'b0;
    enter_wait   = 1'b0;
    next_read    = 1'b0;
    load_op      = 1'b0;
    timeout      = 1'b0;

    case (state_r)
      // -----------------------------------------------------------------------
      S_IDLE: begin
        yield_nxt = 1'b1;
        if (aborting) begin
          watchdog_nxt = '0;
          state_nxt    = S_ABORT;
        end else if (take_op && element_r) begin
          load_op = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      S_WAIT: begin
        if (aborting) begin
          if (pins.erase) begin
            yield_live = 1'b1;
            strobe     = STROBE_RELEASE;
          end else begin
            watchdog_nxt = '0;
            state_nxt    = S_ABORT;
          end
        end else if (yield_r) begin
          yield_live   = 1'b1;
          watchdog_nxt = '0;
        end else if (preempt_r) begin
          yield_nxt    = 1'b1;
          watchdog_nxt = '0;
        end else if (!busy) begin
          // A resume also starts an erase whose first cycle was held off
          if (action_r == ACT_READ) begin
            strobe    = STROBE_READ;
            state_nxt = S_READ;
          end else begin
            step.pulse = (action_r == ACT_PULSE);
            strobe     = pulse_strobe;
            state_nxt  = S_PULSE;
          end
        end else if (watchdog_r == WATCHDOG_LAST) begin
          timeout = 1'b1;
        end else begin
          watchdog_nxt = watchdog_r + 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      S_READ: begin
        if (!pins.read) begin
          // Access held off by the preempt. A sweep word still to be checked
          // that failed goes back to its check, as a discarded read does.
          if (aborting) begin
            watchdog_nxt = '0;
            state_nxt    = S_ABORT;
          end else if (held_fail) begin
            step.restore = 1'b1;
            yield_nxt    = preempt_r;
            state_nxt    = S_CHECK;
          end else begin
            action_nxt = ACT_READ;
            enter_wait = 1'b1;
          end
        end else if (access_last) begin
          if (aborting) begin
            watchdog_nxt = '0;
            state_nxt    = S_ABORT;
          end else if (discard) begin
            step.restore = 1'b1;
            yield_nxt    = preempt_r;
            state_nxt    = S_CHECK;
          end else begin
            step.sample = 1'b1;
            if (op_phase == PH_READ) begin
              if (take_op) begin
                load_op = 1'b1;
              end else begin
                yield_nxt = 1'b1;
                state_nxt = S_IDLE;
              end
            end else if (read_ahead && !busy && !preempt_r) begin
              // Sweeps read the next word before this one is checked
              step.advance = 1'b1;
              strobe       = STROBE_READ;
            end else begin
              yield_nxt = preempt_r;
              state_nxt = S_CHECK;
            end
          end
        end
      end

      // -----------------------------------------------------------------------
      S_CHECK: begin
        if (aborting) begin
          watchdog_nxt = '0;
          state_nxt    = S_ABORT;
        end else begin
          step.check = 1'b1;
          if (again) begin
            action_nxt = ACT_PULSE;
            enter_wait = 1'b1;
          end
          if (check_read) begin
            next_read = 1'b1;
          end
          if (op_done) begin
            if (take_op) begin
              load_op = 1'b1;
            end else begin
              yield_nxt = 1'b1;
              state_nxt = S_IDLE;
            end
          end
        end
      end

      // -----------------------------------------------------------------------
      S_PULSE: begin
        // An erase suspended for the port is parked ahead of an abort, because
        // lowering it here adds a recovery before the functional read. The
        // abort then ends the erase in S_WAIT once the port lets go.
        if (aborting && !(preempt_r && pins.erase)) begin
          strobe       = STROBE_STOP;
          watchdog_nxt = '0;
          state_nxt    = S_ABORT;
        end else if (timer_last && pulse_on) begin
          // A preempt in the last cycle lets the pulse end normally
          strobe     = STROBE_STOP;
          action_nxt = ACT_READ;
          enter_wait = 1'b1;
        end else if (preempt_r) begin
          strobe       = STROBE_SPLIT;
          action_nxt   = ACT_RESUME;
          yield_nxt    = 1'b1;
          watchdog_nxt = '0;
          state_nxt    = S_WAIT;
        end
      end

      // -----------------------------------------------------------------------
      S_END: begin
        yield_nxt = 1'b1;
        if (aborting) begin
          watchdog_nxt = '0;
          state_nxt    = S_ABORT;
        end else begin
          step.record = REC_END;
          element_nxt = 1'b0;
          abort_nxt   = 1'b0;
          state_nxt   = S_IDLE;
        end
      end

      // -----------------------------------------------------------------------
      S_ABORT: begin
        if (preempt_r) begin
          yield_nxt = 1'b1;
        end
        if (!busy) begin
          if (!pins.suspend) begin
            step.record = REC_ABORT;
            element_nxt = 1'b0;
            abort_nxt   = 1'b0;
            yield_nxt   = 1'b1;
            state_nxt   = S_IDLE;
          end
        end else if (watchdog_r == WATCHDOG_LAST) begin
          timeout = 1'b1;
        end else begin
          watchdog_nxt = watchdog_r + 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      default: begin
        step.record = REC_TIMEOUT_END;
        element_nxt = 1'b0;
        abort_nxt   = 1'b0;
        yield_nxt   = 1'b1;
        state_nxt   = S_IDLE;
      end
    endcase

    // -------------------------------------------------------------------------
    // Watchdog expiry
    // -------------------------------------------------------------------------
    if (timeout) begin
      step.record = REC_TIMEOUT;
      strobe      = STROBE_STOP;
      state_nxt   = S_TIMEOUT;
    end

    // -------------------------------------------------------------------------
    // Next op from the queue
    // -------------------------------------------------------------------------
    if (load_op) begin
      step.load = 1'b1;
      case (i_op.kind)
        QOP_READ: begin
          if (state_r == S_IDLE) begin
            action_nxt = ACT_READ;
            enter_wait = 1'b1;
          end else begin
            next_read = 1'b1;
          end
        end
        QOP_PROGRAM, QOP_ERASE: begin
          action_nxt = ACT_PULSE;
          enter_wait = 1'b1;
        end
        default: begin
          yield_nxt = 1'b1;
          state_nxt = S_END;
        end
      endcase
    end

    // -------------------------------------------------------------------------
    // Next read, back to back when possible
    // -------------------------------------------------------------------------
    if (next_read) begin
      action_nxt = ACT_READ;
      if (!busy && !preempt_r && !yield_r) begin
        strobe    = STROBE_READ;
        state_nxt = S_READ;
      end else begin
        enter_wait = 1'b1;
      end
    end

    // Nothing is applied here, so the grant can follow the preempt at once.
    // A grant already given is only taken back while the preempt is low.
    if (enter_wait) begin
      watchdog_nxt = '0;
      yield_live   = yield_r;
      yield_nxt    = preempt_r;
      state_nxt    = S_WAIT;
    end

    // The datapath gives the address and margin of every new read
    step.read = (strobe == STROBE_READ);

    if (i_start) begin
      element_nxt = 1'b1;
      abort_nxt   = 1'b0;
    end

    // Every way into S_ABORT leaves read, program and erase low, so the abort
    // yields to a registered preempt at the same edge as the state it leaves
    // would have. Waiting a cycle in S_ABORT would lengthen the functional
    // read behind a test read or a lowered pulse.
    if (state_nxt == S_ABORT && state_r != S_ABORT && preempt_r) begin
      yield_nxt = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  // The grant is given at once in reset, because the port takes the pins only
  // at a read start, which waits for busy low. Holding it back would cost a
  // waiting read a cycle when a link reset outlasts busy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= S_IDLE;
      action_r   <= ACT_READ;
      watchdog_r <= '0;
      element_r  <= 1'b0;
      abort_r    <= 1'b0;
      preempt_r  <= 1'b0;
      yield_r    <= 1'b1;
    end else begin
      state_r    <= state_nxt;
      action_r   <= action_nxt;
      watchdog_r <= watchdog_nxt;
      element_r  <= element_nxt;
      abort_r    <= abort_nxt;
      preempt_r  <= i_preempt;
      yield_r    <= yield_live ? i_preempt : yield_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_flash        = pins;
  assign o_yield        = yield_r;
  assign o_result_valid = result_valid;
  assign o_result       = result_record;
  assign o_busy         = (state_r != S_IDLE) || result_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_yield_means_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_yield |-> !pins.read && !pins.prog && (!pins.erase || pins.suspend));

  a_grant_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_yield && i_preempt |=> o_yield);

  a_pop_needs_idle_or_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_op |-> state_r == S_IDLE || state_r == S_READ || state_r == S_CHECK);

  a_result_not_while_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid |-> $past(element_r));

  a_pulse_off_only_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == S_PULSE && !pulse_on |-> preempt_r);

  a_read_only_in_read_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pins.read |-> state_r == S_READ);

  a_pins_hold_while_yielded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n |=> !o_yield || $stable({pins.addr, pins.margin}));

  a_op_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_preempt || i_abort || i_halt_mode)
                   take_op |=> s_eventually o_op_ready);

  a_parked_erase_kept_for_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && pins.erase && pins.suspend && i_preempt && !timeout |=> pins.erase);

  // Invariants behind the progress proof
  a_program_only_in_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pins.prog |-> state_r == S_PULSE);

  a_erase_only_in_pulse_or_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pins.erase |-> op_phase == PH_ERASE && (state_r == S_PULSE ||
                   (state_r == S_WAIT && action_r == ACT_RESUME && pins.suspend)));

  a_action_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) action_r <= ACT_RESUME);

  // Busy watchdog. A test access waits in S_WAIT while not yielded and with
  // no preempt or abort registered, and an abort waits in S_ABORT. The
  // WATCHDOG_LIMIT-th busy cycle of a wait gives the TIMEOUT record and then
  // the TIMEOUT end record, and no earlier busy cycle does.
  logic test_waiting;
  logic abort_waiting;
  logic check_timeout_out;
  logic timeout_end;

  assign test_waiting = state_r == S_WAIT && !yield_r && !preempt_r && !aborting;
  assign abort_waiting = state_r == S_ABORT;
  assign check_timeout_out = result_valid && result_record.kind == RES_TIMEOUT && result_record.fail;
  assign timeout_end = result_valid && result_record.kind == RES_END &&
                       result_record.end_code == END_TIMEOUT;

  a_wait_times_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_rst_n && test_waiting && busy)[*WATCHDOG_LIMIT] |=>
                   check_timeout_out && !pins.read && !pins.prog && !pins.erase ##1 timeout_end);

  a_abort_wait_times_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_rst_n && abort_waiting && busy)[*WATCHDOG_LIMIT] |=>
                   check_timeout_out && !pins.read && !pins.prog && !pins.erase ##1 timeout_end);

  // verilog_format: off
  a_wait_no_early_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && test_waiting && !$past(test_waiting) ##0
                   (i_rst_n && test_waiting && busy)[*1:WATCHDOG_LIMIT-1] |=> !check_timeout_out);

  a_abort_wait_no_early_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && abort_waiting && !$past(abort_waiting) ##0
                   (i_rst_n && abort_waiting && busy)[*1:WATCHDOG_LIMIT-1] |=> !check_timeout_out);
  // verilog_format: on

endmodule
