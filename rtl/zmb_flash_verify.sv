// =============================================================================
// zmb_flash_verify.sv: sequencer op phases, verify loop and records
// =============================================================================

module zmb_flash_verify
  import zmb_pkg::*;
#(
    parameter int SECTOR_BITS = 6,
    parameter int ROW_BITS    = 7,
    parameter int COL_BITS    = 4
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  queue_op_t    i_op,
    input  seq_step_t    i_step,
    input  pulse_count_t i_prog_max,
    input  pulse_count_t i_erase_max,
    input  pulse_count_t i_soft_max,
    input  data_t        i_rdata,
    input  logic         i_busy,
    input  logic         i_read,
    input  logic         i_access_last,
    input  logic         i_held,
    output seq_phase_e   o_phase,
    output logic         o_op_done,
    output logic         o_again,
    output logic         o_next_read,
    output logic         o_read_ahead,
    output logic         o_discard,
    output logic         o_held_fail,
    output addr_t        o_addr,
    output data_t        o_wdata,
    output margin_e      o_margin,
    output logic         o_mass,
    output logic         o_result_valid,
    output result_t      o_result
);

  // ---------------------------------------------------------------------------
  // Parameters and functions
  // ---------------------------------------------------------------------------
  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int WORD_BITS = SECTOR_BITS + OFFSET_BITS;

  localparam addr_t OFFSET_MASK = addr_t'((1 << OFFSET_BITS) - 1);
  localparam addr_t MACRO_MASK = addr_t'((1 << WORD_BITS) - 1);
  localparam data_t ALL_ONES = '1;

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

  function automatic margin_e phase_margin(seq_phase_e phase);
    margin_e margin;
    case (phase)
      PH_PROGRAM:    margin = MARGIN_PROGRAM_VERIFY;
      PH_ERASE:      margin = MARGIN_ERASE_VERIFY;
      PH_OVER_ERASE: margin = MARGIN_OVER_ERASE;
      PH_SOFT:       margin = MARGIN_OVER_ERASE;
      default:       margin = MARGIN_NORMAL;
    endcase
    return margin;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  seq_phase_e   phase_r;
  seq_phase_e   phase_nxt;
  queue_op_t    op_r;
  queue_op_t    op_nxt;
  addr_t        word_r;
  addr_t        word_nxt;
  logic         word_last_r;
  pulse_count_t pulses_r;
  pulse_count_t pulses_nxt;
  pulse_count_t soft_r;
  pulse_count_t soft_nxt;
  logic         result_valid_r;
  logic         result_valid_nxt;
  result_t      result_r;
  result_t      result_nxt;
  result_t      timeout_record;
  result_t      abort_record;

  // Sampled read word
  data_t        rdata_r;
  data_t        rdata_nxt;
  logic         ones_r;
  logic         ones_nxt;
  logic         programmed_r;
  logic         programmed_nxt;
  addr_t        check_word_r;
  addr_t        check_word_nxt;
  seq_phase_e   check_phase_r;
  seq_phase_e   check_phase_nxt;
  logic         check_r;
  logic         check_nxt;
  logic         discard_r;
  logic         discard_nxt;
  logic         held_check_r;

  // Address, data and margin pins
  addr_t        addr_r;
  addr_t        addr_nxt;
  data_t        wdata_r;
  data_t        wdata_nxt;
  margin_e      margin_r;
  margin_e      margin_nxt;

  // ---------------------------------------------------------------------------
  // Verdicts on registered state
  // ---------------------------------------------------------------------------
  data_t        rdata;
  addr_t        word_step;
  logic         discard;
  pulse_count_t prog_limit;
  pulse_count_t erase_limit;
  pulse_count_t soft_limit;
  logic         op_done;
  logic         again;
  logic         next_read;
  logic         speculate;
  addr_t        speculate_word;
  seq_phase_e   speculate_phase;
  logic         emit;

  assign rdata = i_rdata;
  assign word_step = word_r + 1'b1;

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

  // Checked word asks for another pulse or for the next word
  always_comb begin
    again     = 1'b0;
    next_read = 1'b0;
    case (phase_r)
      PH_PROGRAM: begin
        again = !op_done;
      end
      PH_ERASE: begin
        if (ones_r) begin
          next_read = 1'b1;
        end else begin
          again = !op_done;
        end
      end
      PH_OVER_ERASE: begin
        if (!ones_r) begin
          again = 1'b1;
        end else if (!word_last_r) begin
          next_read = 1'b1;
        end
      end
      PH_SOFT: begin
        if (!ones_r && soft_r < soft_limit) begin
          again = 1'b1;
        end else begin
          next_read = !word_last_r;
        end
      end
      default: ;
    endcase
  end

  // Sweep word read ahead of the check
  always_comb begin
    speculate       = 1'b0;
    speculate_word  = word_step;
    speculate_phase = phase_r;
    case (phase_r)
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
  end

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
  always_comb begin
    phase_nxt        = phase_r;
    op_nxt           = op_r;
    word_nxt         = word_r;
    pulses_nxt       = pulses_r;
    soft_nxt         = soft_r;
    result_valid_nxt = 1'b0;
    result_nxt       = timeout_record;
    rdata_nxt        = rdata_r;
    ones_nxt         = ones_r;
    programmed_nxt   = programmed_r;
    check_word_nxt   = check_word_r;
    check_phase_nxt  = check_phase_r;
    check_nxt        = 1'b0;
    discard_nxt      = discard && i_read && !i_access_last;
    addr_nxt         = addr_r;
    wdata_nxt        = wdata_r;
    margin_nxt       = margin_r;
    emit             = 1'b0;

    // -------------------------------------------------------------------------
    // New pulse
    // -------------------------------------------------------------------------
    if (i_step.pulse) begin
      case (phase_r)
        PH_ERASE: begin
          pulses_nxt = pulses_r + 1'b1;
          addr_nxt   = op_r.addr;
        end
        PH_SOFT: begin
          soft_nxt = soft_r + 1'b1;
          addr_nxt = word_r;
        end
        default: begin
          if (pulses_r == '0) begin
            wdata_nxt = op_r.data;
          end
          pulses_nxt = pulses_r + 1'b1;
          addr_nxt   = op_r.addr;
        end
      endcase
    end

    // -------------------------------------------------------------------------
    // Read data
    // -------------------------------------------------------------------------
    // A held-off or discarded sweep read goes back to the failing word, whose
    // sample is still held
    if (i_step.restore) begin
      word_nxt  = check_word_r;
      phase_nxt = check_phase_r;
    end

    if (i_step.sample) begin
      rdata_nxt       = rdata;
      ones_nxt        = &rdata;
      programmed_nxt  = ((~op_r.data & rdata) == '0);
      check_word_nxt  = word_r;
      check_phase_nxt = phase_r;

      if (phase_r == PH_READ) begin
        emit = 1'b1;
        result_nxt =
            make_result(RES_READ, 1'b0, op_r.addr, op_r.op_index, '0, rdata, op_r.data, END_OK);
      end
    end

    if (i_step.advance) begin
      check_nxt = 1'b1;
      word_nxt  = speculate_word;
      phase_nxt = speculate_phase;
    end

    // -------------------------------------------------------------------------
    // Check of the sampled word
    // -------------------------------------------------------------------------
    if (i_step.check) begin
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
            wdata_nxt = op_r.data | ~rdata_r;
          end
        end

        PH_ERASE: begin
          if (ones_r) begin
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
          end else if (!word_last_r) begin
            word_nxt = word_step;
          end
        end

        PH_SOFT: begin
          if (again) begin
            wdata_nxt = rdata_r;
          end else begin
            if (!ones_r) begin
              emit = 1'b1;
              result_nxt = make_result(RES_OVER_ERASE, 1'b1, word_r, op_r.op_index, soft_r, rdata_r,
                                       ALL_ONES, END_OK);
            end
            if (!word_last_r) begin
              phase_nxt = PH_OVER_ERASE;
              word_nxt  = word_step;
            end
          end
        end

        default: ;
      endcase
    end

    // -------------------------------------------------------------------------
    // End, abort and timeout records
    // -------------------------------------------------------------------------
    case (i_step.record)
      REC_END: begin
        emit       = 1'b1;
        result_nxt = make_result(RES_END, 1'b0, '0, '0, '0, '0, '0, op_r.end_code);
      end
      REC_ABORT: begin
        emit       = 1'b1;
        result_nxt = abort_record;
      end
      REC_TIMEOUT: begin
        emit       = 1'b1;
        result_nxt = timeout_record;
      end
      REC_TIMEOUT_END: begin
        emit       = 1'b1;
        result_nxt = make_result(RES_END, 1'b0, '0, '0, '0, '0, '0, END_TIMEOUT);
      end
      default: ;
    endcase

    // -------------------------------------------------------------------------
    // Next op from the queue
    // -------------------------------------------------------------------------
    if (i_step.load) begin
      op_nxt     = i_op;
      pulses_nxt = '0;
      soft_nxt   = '0;
      word_nxt   = sweep_first(i_op.mass, i_op.addr);
      case (i_op.kind)
        QOP_READ:    phase_nxt = PH_READ;
        QOP_PROGRAM: phase_nxt = PH_PROGRAM;
        QOP_ERASE:   phase_nxt = PH_ERASE;
        default:     ;
      endcase
    end

    // Address and margin of the word read next
    if (i_step.read) begin
      addr_nxt   = (phase_nxt == PH_READ || phase_nxt == PH_PROGRAM) ? op_nxt.addr : word_nxt;
      margin_nxt = phase_margin(phase_nxt);
    end

    if (emit) begin
      result_valid_nxt = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_last_r    <= 1'b0;
      phase_r        <= PH_READ;
      pulses_r       <= '0;
      soft_r         <= '0;
      result_valid_r <= 1'b0;
      ones_r         <= 1'b0;
      programmed_r   <= 1'b0;
      check_phase_r  <= PH_READ;
      check_r        <= 1'b0;
      discard_r      <= 1'b0;
      held_check_r   <= 1'b0;
    end else begin
      // Registered, which keeps the 17-bit compare off the sweep decisions
      word_last_r    <= sweep_last(op_nxt.mass, word_nxt);
      phase_r        <= phase_nxt;
      pulses_r       <= pulses_nxt;
      soft_r         <= soft_nxt;
      result_valid_r <= result_valid_nxt;
      ones_r         <= ones_nxt;
      programmed_r   <= programmed_nxt;
      check_phase_r  <= check_phase_nxt;
      check_r        <= check_nxt && !i_held;
      discard_r      <= discard_nxt;
      held_check_r   <= check_nxt && i_held;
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

  // In reset, address, data and margin hold until busy is low, as suspend
  // does on the pin side, so the pulse being ended sees no change inside its
  // recovery time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (!i_busy) begin
        addr_r   <= '0;
        wdata_r  <= '0;
        margin_r <= MARGIN_NORMAL;
      end
    end else begin
      addr_r   <= addr_nxt;
      wdata_r  <= wdata_nxt;
      margin_r <= margin_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_phase        = phase_r;
  assign o_op_done      = op_done;
  assign o_again        = again;
  assign o_next_read    = next_read;
  assign o_read_ahead   = speculate;
  assign o_discard      = discard;
  assign o_held_fail    = held_check_r && !ones_r;
  assign o_addr         = addr_r;
  assign o_wdata        = wdata_r;
  assign o_margin       = margin_r;
  assign o_mass         = op_r.mass;
  assign o_result_valid = result_valid_r;
  assign o_result       = result_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_check_inside_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   check_r || discard_r |-> i_read &&
                   (check_phase_r == PH_ERASE || check_phase_r == PH_OVER_ERASE));

  a_pulse_below_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_step.pulse |->
                   ((phase_r == PH_SOFT) ? (soft_r < soft_limit) :
                   (pulses_r < ((phase_r == PH_ERASE) ? erase_limit : prog_limit))));

  a_pins_hold_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_busy |=> $stable({addr_r, wdata_r, margin_r}));

  a_codes_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   phase_r <= PH_SOFT && check_phase_r <= PH_SOFT);

endmodule
