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
  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int WORD_BITS = SECTOR_BITS + OFFSET_BITS;
  localparam int ACCESS_W = (T_ACC > 1) ? $clog2(T_ACC) : 1;
  localparam int WATCHDOG_W = $clog2(WATCHDOG_LIMIT + 1);

  localparam logic [ACCESS_W-1:0] ACCESS_LAST = ACCESS_W'(T_ACC - 1);
  localparam logic [WATCHDOG_W-1:0] WATCHDOG_LAST = WATCHDOG_W'(WATCHDOG_LIMIT - 1);
  localparam addr_t OFFSET_MASK = addr_t'((1 << OFFSET_BITS) - 1);
  localparam addr_t MACRO_MASK = addr_t'((1 << WORD_BITS) - 1);
  localparam data_t ALL_ONES = '1;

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

  typedef enum logic [2:0] {
    PH_READ       = 3'd0,
    PH_PROGRAM    = 3'd1,
    PH_ERASE      = 3'd2,
    PH_OVER_ERASE = 3'd3,
    PH_SOFT       = 3'd4
  } phase_e;

  typedef enum logic [1:0] {
    ACT_READ   = 2'd0,
    ACT_PULSE  = 2'd1,
    ACT_RESUME = 2'd2
  } action_e;

  function automatic result_t make_result(result_kind_e kind, logic fail, addr_t addr,
                                          logic [1:0] op_index, pulse_count_t pulses, data_t rdata,
                                          data_t expected, end_code_e end_code);
    result_t result;
    result.kind     = kind;
    result.fail     = fail;
    result.addr     = addr;
    result.op_index = op_index;
    result.pulses   = pulses;
    result.rdata    = rdata;
    result.expected = expected;
    result.end_code = end_code;
    return result;
  endfunction

  function automatic addr_t sweep_first(logic mass, addr_t addr);
    return mass ? '0 : (addr & ~OFFSET_MASK);
  endfunction

  function automatic logic sweep_last(logic mass, addr_t addr);
    return mass ? ((addr & MACRO_MASK) == MACRO_MASK) : ((addr & OFFSET_MASK) == OFFSET_MASK);
  endfunction

  function automatic margin_e phase_margin(phase_e phase);
    case (phase)  /* verilator coverage_off */  // Case items that end in return are never counted by the coverage build, although every verify read runs one
      PH_PROGRAM:    return MARGIN_PROGRAM_VERIFY;
      PH_ERASE:      return MARGIN_ERASE_VERIFY;
      PH_OVER_ERASE: return MARGIN_OVER_ERASE;
      PH_SOFT:       return MARGIN_OVER_ERASE;
      default:       return MARGIN_NORMAL;
    endcase  /* verilator coverage_on */
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  state_e                        state_r;
  state_e                        state_nxt;
  phase_e                        phase_r;
  phase_e                        phase_nxt;
  action_e                       action_r;
  action_e                       action_nxt;
  queue_op_t                     op_r;
  queue_op_t                     op_nxt;
  addr_t                         word_r;
  addr_t                         word_nxt;
  logic                          word_last_r;
  pulse_count_t                  pulses_r;
  pulse_count_t                  pulses_nxt;
  pulse_count_t                  soft_r;
  pulse_count_t                  soft_nxt;
  logic         [  ACCESS_W-1:0] access_r;
  logic         [  ACCESS_W-1:0] access_nxt;
  logic         [WATCHDOG_W-1:0] watchdog_r;
  logic         [WATCHDOG_W-1:0] watchdog_nxt;
  logic                          element_r;
  logic                          element_nxt;
  logic                          abort_r;
  logic                          abort_nxt;
  logic                          result_valid_r;
  logic                          result_valid_nxt;
  result_t                       result_r;
  result_t                       result_nxt;
  result_t                       timeout_record;
  result_t                       abort_record;
  logic                          preempt_r;

  // Sampled read word
  data_t                         rdata_r;
  data_t                         rdata_nxt;
  logic                          ones_r;
  logic                          ones_nxt;
  logic                          programmed_r;
  logic                          programmed_nxt;
  addr_t                         check_word_r;
  addr_t                         check_word_nxt;
  phase_e                        check_phase_r;
  phase_e                        check_phase_nxt;
  logic                          check_r;
  logic                          check_nxt;
  logic                          discard_r;
  logic                          discard_nxt;
  logic                          held_check_r;
  logic                          read_held;

  // Macro pins
  addr_t                         addr_r;
  addr_t                         addr_nxt;
  data_t                         wdata_r;
  data_t                         wdata_nxt;
  logic                          read_r;
  logic                          read_nxt;
  margin_e                       margin_r;
  margin_e                       margin_nxt;
  logic                          prog_r;
  logic                          prog_nxt;
  logic                          erase_r;
  logic                          erase_nxt;
  logic                          mass_r;
  logic                          mass_nxt;
  logic                          suspend_r;
  logic                          suspend_nxt;
  logic                          yield_r;
  logic                          yield_nxt;
  // The grant follows the live preempt through the last mux only
  logic                          yield_live;

  // ---------------------------------------------------------------------------
  // Status of the current access
  // ---------------------------------------------------------------------------
  logic                          busy;
  data_t                         rdata;
  addr_t                         word_step;
  logic                          access_last;
  logic                          aborting;
  logic                          gate_open;
  logic                          pulse_on;
  logic                          hold;
  logic                          discard;
  logic                          timer_load;
  logic                          timer_last;
  width_t                        timer_width;
  width_t                        timer_prescale;
  pulse_count_t                  prog_limit;
  pulse_count_t                  erase_limit;
  pulse_count_t                  soft_limit;
  logic                          op_done;
  logic                          op_ready;
  logic                          take_op;

  assign busy = i_flash.busy;
  assign rdata = i_flash.rdata;
  assign word_step = word_r + 1'b1;
  assign access_last = (access_r == ACCESS_LAST);
  assign aborting = abort_r || (i_abort && element_r);
  assign gate_open = !i_halt_mode || (!i_diag_busy && !i_halted && !result_valid_r);
  assign pulse_on = prog_r || (erase_r && !suspend_r);

  // The live preempt only holds off a pulse or a new access. Every other
  // decision waits for the registered copy, which keeps the AHB address
  // decode off the state.
  assign hold = i_preempt && (state_r == S_WAIT || state_r == S_PULSE);

  // A read issued behind a failing sweep word runs to its end unused
  assign discard = discard_r || (check_r && !ones_r);

  assign prog_limit = (i_prog_max == '0) ? pulse_count_t'(1) : i_prog_max;
  assign erase_limit = (i_erase_max == '0) ? pulse_count_t'(1) : i_erase_max;
  assign soft_limit = (i_soft_max == '0) ? pulse_count_t'(1) : i_soft_max;

  // Op ends with the checked word
  always_comb begin
    case (phase_r)
      PH_PROGRAM:    op_done = programmed_r || (pulses_r >= prog_limit);
      PH_ERASE:      op_done = !ones_r && (pulses_r >= erase_limit);
      PH_OVER_ERASE: op_done = ones_r && word_last_r;
      PH_SOFT:       op_done = word_last_r && (ones_r || (soft_r >= soft_limit));
      default:       op_done = 1'b1;
    endcase
  end

  // Op hand-over at the end of a read is only used in continue mode, because
  // in halt mode the record of the finishing op has to reach diagnosis first.
  // Without an element the queue is drained, so ops left behind by a timeout
  // never reach the next command.
  always_comb begin
    case (state_r)
      S_IDLE: op_ready = element_r ? (!aborting && gate_open) : !i_start;
      S_READ:
      op_ready = access_last && (phase_r == PH_READ) && !aborting && element_r && !i_halt_mode;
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
    case (phase_r)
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

  // The result register is loaded in every cycle and read only under its
  // valid flag. It defaults to the timeout record, and the abort end record
  // shares that payload, so busy steers only the kind and end code bits.
  always_comb begin
    timeout_record = make_result(
      RES_TIMEOUT,
      1'b1,
      op_r.addr,
      op_r.op_index,
      '0,
      '0,
      (op_r.kind == QOP_ERASE) ? ALL_ONES : op_r.data,
      END_OK
    );
    abort_record = timeout_record;
    abort_record.kind = RES_END;
    abort_record.fail = 1'b0;
    abort_record.end_code = END_ABORTED;
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  logic   enter_wait;
  logic   next_read;
  logic   load_op;
  logic   timeout;
  logic   emit;
  logic   speculate;
  addr_t  speculate_word;
  phase_e speculate_phase;

  always_comb begin
    state_nxt        = state_r;
    phase_nxt        = phase_r;
    action_nxt       = action_r;
    op_nxt           = op_r;
    word_nxt         = word_r;
    pulses_nxt       = pulses_r;
    soft_nxt         = soft_r;
    access_nxt       = access_r;
    watchdog_nxt     = watchdog_r;
    element_nxt      = element_r;
    abort_nxt        = aborting;
    result_valid_nxt = 1'b0;
    result_nxt       = timeout_record;
    rdata_nxt        = rdata_r;
    ones_nxt         = ones_r;
    programmed_nxt   = programmed_r;
    check_word_nxt   = check_word_r;
    check_phase_nxt  = check_phase_r;
    check_nxt        = 1'b0;
    discard_nxt      = 1'b0;
    addr_nxt         = addr_r;
    wdata_nxt        = wdata_r;
    read_nxt         = read_r;
    margin_nxt       = margin_r;
    prog_nxt         = prog_r;
    erase_nxt        = erase_r;
    mass_nxt         = mass_r;
    suspend_nxt      = suspend_r;
    yield_nxt        = yield_r;
    yield_live       = 1'b0;
    enter_wait       = 1'b0;
    next_read        = 1'b0;
    load_op          = 1'b0;
    timeout          = 1'b0;
    emit             = 1'b0;
    speculate        = 1'b0;
    speculate_word   = word_step;
    speculate_phase  = phase_r;

    // Suspend left from an ended erase
    if (suspend_r && !erase_r && !busy) begin
      suspend_nxt = 1'b0;
    end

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
          if (erase_r) begin
            // Lowered only without a preempt, so a read never meets its recovery
            yield_live = 1'b1;
            erase_nxt  = i_preempt;
            mass_nxt   = mass_r && i_preempt;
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
          case (action_r)
            ACT_READ: begin
              read_nxt   = 1'b1;
              addr_nxt   = (phase_r == PH_READ || phase_r == PH_PROGRAM) ? op_r.addr : word_r;
              margin_nxt = phase_margin(phase_r);
              access_nxt = '0;
              state_nxt  = S_READ;
            end
            ACT_PULSE: begin
              state_nxt = S_PULSE;
              case (phase_r)
                PH_ERASE: begin
                  pulses_nxt = pulses_r + 1'b1;
                  addr_nxt   = op_r.addr;
                  erase_nxt  = 1'b1;
                  mass_nxt   = op_r.mass;
                end
                PH_SOFT: begin
                  soft_nxt = soft_r + 1'b1;
                  addr_nxt = word_r;
                  prog_nxt = 1'b1;
                end
                default: begin
                  if (pulses_r == '0) begin
                    wdata_nxt = op_r.data;
                  end
                  pulses_nxt = pulses_r + 1'b1;
                  addr_nxt   = op_r.addr;
                  prog_nxt   = 1'b1;
                end
              endcase
            end
            default: begin
              // Also starts an erase whose first cycle was held off
              state_nxt = S_PULSE;
              if (phase_r == PH_ERASE) begin
                erase_nxt   = 1'b1;
                mass_nxt    = op_r.mass;
                suspend_nxt = 1'b0;
              end else begin
                prog_nxt = 1'b1;
              end
            end
          endcase
        end else if (watchdog_r == WATCHDOG_LAST) begin
          timeout = 1'b1;
        end else begin
          watchdog_nxt = watchdog_r + 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      S_READ: begin
        discard_nxt = discard;
        if (!read_r) begin
          // Access held off by the preempt. A sweep word still to be checked
          // that failed goes back to its check, as a discarded read does.
          if (aborting) begin
            watchdog_nxt = '0;
            state_nxt    = S_ABORT;
          end else if (held_check_r && !ones_r) begin
            word_nxt  = check_word_r;
            phase_nxt = check_phase_r;
            yield_nxt = preempt_r;
            state_nxt = S_CHECK;
          end else begin
            action_nxt = ACT_READ;
            enter_wait = 1'b1;
          end
        end else if (!access_last) begin
          access_nxt = access_r + 1'b1;
        end else begin
          read_nxt    = 1'b0;
          discard_nxt = 1'b0;
          if (aborting) begin
            watchdog_nxt = '0;
            state_nxt    = S_ABORT;
          end else if (discard) begin
            // Back to the failing word, whose sample is still held
            word_nxt  = check_word_r;
            phase_nxt = check_phase_r;
            yield_nxt = preempt_r;
            state_nxt = S_CHECK;
          end else begin
            rdata_nxt       = rdata;
            ones_nxt        = &rdata;
            programmed_nxt  = ((~op_r.data & rdata) == '0);
            check_word_nxt  = word_r;
            check_phase_nxt = phase_r;

            case (phase_r)
              PH_READ: begin
                emit = 1'b1;
                result_nxt = make_result(RES_READ, 1'b0, op_r.addr, op_r.op_index, '0, rdata,
                                         op_r.data, END_OK);
                if (take_op) begin
                  load_op = 1'b1;
                end else begin
                  yield_nxt = 1'b1;
                  state_nxt = S_IDLE;
                end
              end
              PH_ERASE: begin
                speculate = 1'b1;
                if (word_last_r) begin
                  speculate_phase = PH_OVER_ERASE;
                  speculate_word  = sweep_first(op_r.mass, op_r.addr);
                end
              end
              PH_OVER_ERASE: begin
                speculate = !word_last_r;
              end
              default: ;
            endcase

            // Sweeps read the next word before this one is checked
            if (speculate && !busy && !preempt_r) begin
              check_nxt  = 1'b1;
              word_nxt   = speculate_word;
              phase_nxt  = speculate_phase;
              read_nxt   = 1'b1;
              addr_nxt   = speculate_word;
              margin_nxt = phase_margin(speculate_phase);
              access_nxt = '0;
            end else if (phase_r != PH_READ) begin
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
          case (phase_r)
            PH_PROGRAM: begin
              if (op_done) begin
                emit = 1'b1;
                result_nxt = make_result(
                  RES_PROGRAM,
                  !programmed_r,
                  op_r.addr,
                  op_r.op_index,
                  pulses_r,
                  rdata_r,
                  op_r.data,
                  END_OK
                );
              end else begin
                wdata_nxt  = op_r.data | ~rdata_r;
                action_nxt = ACT_PULSE;
                enter_wait = 1'b1;
              end
            end

            PH_ERASE: begin
              if (ones_r) begin
                next_read = 1'b1;
                if (word_last_r) begin
                  phase_nxt = PH_OVER_ERASE;
                  word_nxt  = sweep_first(op_r.mass, op_r.addr);
                end else begin
                  word_nxt = word_step;
                end
              end else if (op_done) begin
                emit = 1'b1;
                result_nxt = make_result(RES_ERASE, 1'b1, word_r, op_r.op_index, pulses_r, rdata_r,
                                         ALL_ONES, END_OK);
              end else begin
                action_nxt = ACT_PULSE;
                enter_wait = 1'b1;
              end
            end

            PH_OVER_ERASE: begin
              if (!ones_r) begin
                emit = 1'b1;
                result_nxt = make_result(RES_REPAIRED, 1'b0, word_r, op_r.op_index, '0, rdata_r,
                                         ALL_ONES, END_OK);
                wdata_nxt = rdata_r;
                soft_nxt = '0;
                phase_nxt = PH_SOFT;
                action_nxt = ACT_PULSE;
                enter_wait = 1'b1;
              end else if (!word_last_r) begin
                word_nxt  = word_step;
                next_read = 1'b1;
              end
            end

            PH_SOFT: begin
              if (!ones_r && soft_r < soft_limit) begin
                wdata_nxt  = rdata_r;
                action_nxt = ACT_PULSE;
                enter_wait = 1'b1;
              end else begin
                if (!ones_r) begin
                  emit = 1'b1;
                  result_nxt = make_result(RES_OVER_ERASE, 1'b1, word_r, op_r.op_index, soft_r,
                                           rdata_r, ALL_ONES, END_OK);
                end
                if (!word_last_r) begin
                  phase_nxt = PH_OVER_ERASE;
                  word_nxt  = word_step;
                  next_read = 1'b1;
                end
              end
            end

            default: ;
          endcase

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
        if (aborting && !(preempt_r && erase_r)) begin
          prog_nxt     = 1'b0;
          erase_nxt    = 1'b0;
          mass_nxt     = 1'b0;
          watchdog_nxt = '0;
          state_nxt    = S_ABORT;
        end else if (timer_last && pulse_on) begin
          // A preempt in the last cycle lets the pulse end normally
          prog_nxt   = 1'b0;
          erase_nxt  = 1'b0;
          mass_nxt   = 1'b0;
          action_nxt = ACT_READ;
          enter_wait = 1'b1;
        end else if (preempt_r) begin
          prog_nxt = 1'b0;
          if (erase_r) begin
            suspend_nxt = 1'b1;
          end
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
          emit        = 1'b1;
          result_nxt  = make_result(RES_END, 1'b0, '0, '0, '0, '0, '0, op_r.end_code);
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
          if (!suspend_r) begin
            emit        = 1'b1;
            result_nxt  = abort_record;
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
        emit        = 1'b1;
        result_nxt  = make_result(RES_END, 1'b0, '0, '0, '0, '0, '0, END_TIMEOUT);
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
      emit = 1'b1;
      result_nxt = make_result(
        RES_TIMEOUT,
        1'b1,
        op_r.addr,
        op_r.op_index,
        '0,
        '0,
        (op_r.kind == QOP_ERASE) ? ALL_ONES : op_r.data,
        END_OK
      );
      read_nxt = 1'b0;
      prog_nxt = 1'b0;
      erase_nxt = 1'b0;
      mass_nxt = 1'b0;
      state_nxt = S_TIMEOUT;
    end

    // -------------------------------------------------------------------------
    // Next op from the queue
    // -------------------------------------------------------------------------
    if (load_op) begin
      op_nxt     = i_op;
      pulses_nxt = '0;
      soft_nxt   = '0;
      word_nxt   = sweep_first(i_op.mass, i_op.addr);
      case (i_op.kind)
        QOP_READ: begin
          phase_nxt = PH_READ;
          if (state_r == S_IDLE) begin
            action_nxt = ACT_READ;
            enter_wait = 1'b1;
          end else begin
            next_read = 1'b1;
          end
        end
        QOP_PROGRAM: begin
          phase_nxt  = PH_PROGRAM;
          action_nxt = ACT_PULSE;
          enter_wait = 1'b1;
        end
        QOP_ERASE: begin
          phase_nxt  = PH_ERASE;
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
        read_nxt   = 1'b1;
        addr_nxt   = (phase_nxt == PH_READ) ? op_nxt.addr : word_nxt;
        margin_nxt = phase_margin(phase_nxt);
        access_nxt = '0;
        state_nxt  = S_READ;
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

    // -------------------------------------------------------------------------
    // Pulse held off by the live preempt
    // -------------------------------------------------------------------------
    // Program drops, a running erase is suspended and a new erase does not
    // start. The state follows in the next cycle from the registered preempt.
    if (hold) begin
      prog_nxt = 1'b0;
      if (!erase_r) begin
        erase_nxt = 1'b0;
        mass_nxt  = 1'b0;
      end else if (erase_nxt) begin
        suspend_nxt = 1'b1;
      end
    end

    if (emit) begin
      result_valid_nxt = 1'b1;
    end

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
  // Control flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= S_IDLE;
      word_last_r    <= 1'b0;
      phase_r        <= PH_READ;
      action_r       <= ACT_READ;
      pulses_r       <= '0;
      soft_r         <= '0;
      access_r       <= '0;
      watchdog_r     <= '0;
      element_r      <= 1'b0;
      abort_r        <= 1'b0;
      result_valid_r <= 1'b0;
      preempt_r      <= 1'b0;
      ones_r         <= 1'b0;
      programmed_r   <= 1'b0;
      check_phase_r  <= PH_READ;
      check_r        <= 1'b0;
      discard_r      <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      // Registered, which keeps the 17-bit compare off the sweep decisions
      word_last_r    <= sweep_last(op_nxt.mass, word_nxt);
      phase_r        <= phase_nxt;
      action_r       <= action_nxt;
      pulses_r       <= pulses_nxt;
      soft_r         <= soft_nxt;
      access_r       <= access_nxt;
      watchdog_r     <= watchdog_nxt;
      element_r      <= element_nxt;
      abort_r        <= abort_nxt;
      result_valid_r <= result_valid_nxt;
      preempt_r      <= i_preempt;
      ones_r         <= ones_nxt;
      programmed_r   <= programmed_nxt;
      check_phase_r  <= check_phase_nxt;
      check_r        <= check_nxt && !read_held;
      discard_r      <= discard_nxt;
    end
  end

  // Loaded before use
  always_ff @(posedge i_clk) begin
    op_r         <= op_nxt;
    word_r       <= word_nxt;
    result_r     <= result_nxt;
    rdata_r      <= rdata_nxt;
    check_word_r <= check_word_nxt;
  end

  // ---------------------------------------------------------------------------
  // Macro pins
  // ---------------------------------------------------------------------------
  // A new access that meets the live preempt is held off in the last gate of
  // read, so a functional read never waits behind a test access that started
  // after its address phase. The state sees read low and yields next cycle.
  assign read_held = i_preempt && read_nxt && (state_r != S_READ || access_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_check_r <= 1'b0;
    end else begin
      held_check_r <= check_nxt && read_held;
    end
  end

  // In reset the strobes drop at once. Suspend, address, data and margin hold
  // until busy is low, so the pulse being ended sees no change inside its
  // recovery time. The grant is given at once, because the port takes the
  // pins only at a read start, which waits for busy low. Holding it back
  // would cost a waiting read a cycle when a link reset outlasts busy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= 1'b0;
      prog_r  <= 1'b0;
      erase_r <= 1'b0;
      mass_r  <= 1'b0;
      yield_r <= 1'b1;
      if (!busy) begin
        suspend_r <= 1'b0;
        addr_r    <= '0;
        wdata_r   <= '0;
        margin_r  <= MARGIN_NORMAL;
      end
    end else begin
      read_r    <= read_nxt && !read_held;
      prog_r    <= prog_nxt;
      erase_r   <= erase_nxt;
      mass_r    <= mass_nxt;
      suspend_r <= suspend_nxt;
      addr_r    <= addr_nxt;
      wdata_r   <= wdata_nxt;
      margin_r  <= margin_nxt;
      yield_r   <= yield_live ? i_preempt : yield_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_flash.addr       = addr_r;
  assign o_flash.wdata      = wdata_r;
  assign o_flash.read       = read_r;
  assign o_flash.margin     = margin_r;
  assign o_flash.prog       = prog_r;
  assign o_flash.erase      = erase_r;
  assign o_flash.erase_mass = mass_r;
  assign o_flash.suspend    = suspend_r;
  assign o_yield            = yield_r;
  assign o_result_valid     = result_valid_r;
  assign o_result           = result_r;
  assign o_busy             = (state_r != S_IDLE) || result_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_yield_means_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_yield |-> !read_r && !prog_r && (!erase_r || suspend_r));

  a_grant_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_yield && i_preempt |=> o_yield);

  a_one_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(read_r && (prog_r || (erase_r && !suspend_r))) && !(prog_r && erase_r));

  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && busy && !read_r && !prog_r && (!erase_r || suspend_r)
                   |=> !read_r && !prog_r && (!erase_r || suspend_r));

  a_mass_with_erase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mass_r |-> erase_r);

  a_pop_needs_idle_or_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_op |-> state_r == S_IDLE || state_r == S_READ || state_r == S_CHECK);

  a_result_not_while_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid_r |-> $past(element_r));

  a_pulse_off_only_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == S_PULSE && !pulse_on |-> preempt_r);

  a_check_inside_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   check_r || discard_r |-> state_r == S_READ && read_r &&
                   (check_phase_r == PH_ERASE || check_phase_r == PH_OVER_ERASE));

  a_no_access_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && busy |=> (!read_r || ($past(read_r) && !$past(access_last))) &&
                   (!prog_r || $past(prog_r)) &&
                   (!erase_r || suspend_r || ($past(erase_r) && !$past(suspend_r))));

  a_pins_hold_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && busy |=> $stable({addr_r, wdata_r, margin_r}));

  a_pins_hold_while_yielded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n |=> !o_yield || $stable({addr_r, margin_r}));

  a_read_held_for_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && read_r && !access_last |=> read_r && $stable({addr_r, margin_r}));

  a_op_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_preempt || i_abort || i_halt_mode)
                   take_op |=> s_eventually o_op_ready);

  a_parked_erase_kept_for_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && erase_r && suspend_r && i_preempt && !timeout |=> erase_r);

  // Invariants behind the progress proof
  a_program_only_in_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prog_r |-> state_r == S_PULSE);

  a_erase_only_in_pulse_or_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   erase_r |-> phase_r == PH_ERASE && (state_r == S_PULSE ||
                   (state_r == S_WAIT && action_r == ACT_RESUME && suspend_r)));

  a_next_pulse_below_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == S_WAIT && action_r == ACT_PULSE |->
                   ((phase_r == PH_SOFT) ? (soft_r < soft_limit) :
                   (pulses_r < ((phase_r == PH_ERASE) ? erase_limit : prog_limit))));

  a_codes_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   phase_r <= PH_SOFT && check_phase_r <= PH_SOFT && action_r <= ACT_RESUME);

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
  assign check_timeout_out = result_valid_r && result_r.kind == RES_TIMEOUT && result_r.fail;
  assign timeout_end = result_valid_r && result_r.kind == RES_END &&
                       result_r.end_code == END_TIMEOUT;

  a_wait_times_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_rst_n && test_waiting && busy)[*WATCHDOG_LIMIT] |=>
                   check_timeout_out && !read_r && !prog_r && !erase_r ##1 timeout_end);

  a_abort_wait_times_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_rst_n && abort_waiting && busy)[*WATCHDOG_LIMIT] |=>
                   check_timeout_out && !read_r && !prog_r && !erase_r ##1 timeout_end);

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
