// =============================================================================
// zmb_result_diag.sv: result comparator, fail log and diagnosis registers
// =============================================================================

module zmb_result_diag
  import zmb_pkg::*;
#(
    parameter int MACRO_OFFSET = 0
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_result_valid,
    input  result_t                         i_result,
    input  macro_t                          i_macro,
    input  logic         [ELEMENT_ID_W-1:0] i_elem_id,
    input  logic                            i_halt_mode,
    input  logic                            i_start,
    input  logic                            i_continue,
    input  logic                            i_log_pop,
    input  logic                            i_log_clear,
    input  logic                            i_hist_clear,
    input  logic                            i_read,
    input  reg_addr_t                       i_read_addr,
    output reg_data_t                       o_read_data,
    output logic                            o_busy,
    output logic                            o_halted,
    output logic                            o_error,
    output logic                            o_done,
    output end_code_e                       o_done_code,
    output logic         [ LOG_COUNT_W-1:0] o_log_count,
    output logic                            o_saturated,
    output logic                            o_fail,
    output fail_record_t                    o_fail_record
);

  // ---------------------------------------------------------------------------
  // Register word layouts
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int     ADDR_FIELD_LSB     = 0;
  localparam int     MACRO_FIELD_LSB    = 17;
  localparam int     OP_INDEX_FIELD_LSB = 19;
  localparam int     TYPE_FIELD_LSB     = 21;
  localparam int     PULSES_FIELD_LSB   = 24;
  localparam int     VALID_BIT          = 31;
  localparam int     ELEMENT_ID_LSB     = 8;
  localparam int     SATURATED_BIT      = 31;
  localparam int     DATA_WORD_W        = 32;
  localparam int     DATA_TOP_W         = DATA_W - 2 * DATA_WORD_W;
  localparam macro_t MACRO_ADD          = MACRO_W'(MACRO_OFFSET);
  // verilog_format: on

  localparam logic [REG_ADDR_W-PULSE_COUNT_W-1:0] HIST_PAGE =
      REG_HIST_BASE[REG_ADDR_W-1:PULSE_COUNT_W];

  // Fields are passed one by one, because a whole record would leave its data
  // bits unused in lint
  function automatic reg_data_t address_word(addr_t addr, macro_t macro, logic [1:0] op_index,
                                             fail_type_e fail_type, pulse_count_t pulses,
                                             logic valid);
    reg_data_t word;
    word                                     = '0;
    word[ADDR_FIELD_LSB+:ADDR_W]             = addr;
    word[MACRO_FIELD_LSB+:MACRO_W]           = macro;
    word[OP_INDEX_FIELD_LSB+:2]              = op_index;
    word[TYPE_FIELD_LSB+:$bits(fail_type_e)] = fail_type;
    word[PULSES_FIELD_LSB+:PULSE_COUNT_W]    = pulses;
    word[VALID_BIT]                          = valid;
    return word;
  endfunction

  function automatic reg_data_t data_word(data_t data, int index);
    reg_data_t word;
    word = '0;
    if (index < 2) begin
      word = data[index*DATA_WORD_W+:DATA_WORD_W];
    end else begin
      word[DATA_TOP_W-1:0] = data[DATA_W-1-:DATA_TOP_W];
    end
    return word;
  endfunction

  function automatic logic end_code_raises_error(end_code_e code);
    return (code inside {[END_RESERVED_OP : END_ZERO_TO_ONE]}) || (code == END_TIMEOUT);
  endfunction

  // ---------------------------------------------------------------------------
  // Compare and classify
  // ---------------------------------------------------------------------------
  logic         entering_fail;
  fail_type_e   entering_type;
  fail_record_t entering_record;

  always_comb begin
    entering_fail = 1'b0;
    entering_type = FAIL_READ;
    case (i_result.kind)
      RES_READ: begin
        entering_fail = (i_result.rdata != i_result.expected);
        entering_type = FAIL_READ;
      end
      RES_PROGRAM: begin
        entering_fail = i_result.fail;
        entering_type = FAIL_PROGRAM;
      end
      RES_ERASE: begin
        entering_fail = 1'b1;
        entering_type = FAIL_ERASE;
      end
      RES_OVER_ERASE: begin
        entering_fail = 1'b1;
        entering_type = FAIL_OVER_ERASE;
      end
      RES_REPAIRED: begin
        entering_fail = 1'b1;
        entering_type = FAIL_OVER_ERASE_REPAIRED;
      end
      RES_TIMEOUT: begin
        entering_fail = 1'b1;
        entering_type = FAIL_TIMEOUT;
      end
      RES_END: ;
      /* verilator coverage_off */ default: ;  // The sequencer never sends the one unnamed result kind
    endcase  /* verilator coverage_on */
  end

  always_comb begin
    entering_record.macro     = i_macro + MACRO_ADD;
    entering_record.addr      = i_result.addr;
    entering_record.elem_id   = i_elem_id;
    entering_record.op_index  = i_result.op_index;
    entering_record.fail_type = entering_type;
    entering_record.pulses    = i_result.pulses;
    entering_record.rdata     = i_result.rdata;
    entering_record.expected  = i_result.expected;
  end

  // ---------------------------------------------------------------------------
  // Stage 1: classified record
  // ---------------------------------------------------------------------------
  logic         s1_valid_r;
  logic         s1_fail_r;
  logic         s1_raises_r;
  logic         s1_program_r;
  logic         s1_end_r;
  end_code_e    s1_end_code_r;
  fail_record_t s1_record_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r    <= 1'b0;
      s1_fail_r     <= 1'b0;
      s1_raises_r   <= 1'b0;
      s1_program_r  <= 1'b0;
      s1_end_r      <= 1'b0;
      s1_end_code_r <= END_OK;
    end else begin
      s1_valid_r    <= i_result_valid;
      s1_fail_r     <= i_result_valid && entering_fail;
      s1_raises_r   <= i_result_valid && entering_fail && (i_result.kind != RES_REPAIRED);
      s1_program_r  <= i_result_valid && (i_result.kind == RES_PROGRAM);
      s1_end_r      <= i_result_valid && (i_result.kind == RES_END);
      s1_end_code_r <= i_result.end_code;
    end
  end

  // No reset, because the record is used only under the stage 1 flags
  always_ff @(posedge i_clk) begin
    if (i_result_valid) begin
      s1_record_r <= entering_record;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: fail log, histogram and ERR
  // ---------------------------------------------------------------------------
  fail_record_t                      log_head;
  logic         [   LOG_COUNT_W-1:0] log_count;
  logic         [    OVERFLOW_W-1:0] log_overflow;
  logic                              log_saturated;
  logic                              log_not_empty;
  pulse_count_t                      hist_bin;
  logic         [HIST_COUNTER_W-1:0] hist_read_count;

  zmb_fail_log u_fail_log (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (s1_fail_r),
      .i_record   (s1_record_r),
      .i_pop      (i_log_pop),
      .i_clear    (i_log_clear),
      .o_head     (log_head),
      .o_count    (log_count),
      .o_overflow (log_overflow),
      .o_saturated(log_saturated)
  );

  assign log_not_empty = (log_count != '0);
  assign hist_bin      = s1_fail_r ? '0 : s1_record_r.pulses;

  zmb_histogram u_histogram (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_increment (s1_program_r),
      .i_bin       (hist_bin),
      .i_clear     (i_hist_clear),
      .i_read_bin  (i_read_addr[PULSE_COUNT_W-1:0]),
      .o_read_count(hist_read_count)
  );

  fail_record_t err_record_r;
  logic         err_valid_r;
  logic         err_valid_nxt;

  assign err_valid_nxt = (err_valid_r && !i_log_clear) || s1_fail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_record_r <= '0;
      err_valid_r  <= 1'b0;
    end else begin
      if (s1_fail_r) begin
        err_record_r <= s1_record_r;
      end
      err_valid_r <= err_valid_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: element status
  // ---------------------------------------------------------------------------
  logic      error_r;
  logic      error_nxt;
  logic      halted_r;
  logic      halted_nxt;
  logic      done_r;
  end_code_e done_code_r;
  logic      fail_r;

  // A fail meeting a start or a continue wins, because it is the newer event
  always_comb begin
    error_nxt  = error_r && !i_start;
    halted_nxt = halted_r && !i_start && !i_continue && !s1_end_r;
    if (s1_raises_r || (s1_end_r && end_code_raises_error(s1_end_code_r))) begin
      error_nxt = 1'b1;
    end
    if (s1_raises_r && i_halt_mode) begin
      halted_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r     <= 1'b0;
      halted_r    <= 1'b0;
      done_r      <= 1'b0;
      done_code_r <= END_OK;
      fail_r      <= 1'b0;
    end else begin
      error_r  <= error_nxt;
      halted_r <= halted_nxt;
      done_r   <= s1_end_r;
      fail_r   <= s1_fail_r;
      if (s1_end_r) begin
        done_code_r <= s1_end_code_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register read port
  // ---------------------------------------------------------------------------
  logic                            read_err_addr;
  logic                            read_hist;
  data_t                           snapshot_rdata_r;
  logic         [ELEMENT_ID_W-1:0] snapshot_elem_id_r;
  fail_record_t                    head_record;
  reg_data_t                       read_word;
  reg_data_t                       read_data_r;

  // A fail landing in the cycle of the ERR_ADDR read is not seen by the read
  // nor by the snapshot, because both take the flops before that edge.
  assign read_err_addr = i_read && (i_read_addr == REG_ERR_ADDR);
  assign read_hist = (i_read_addr[REG_ADDR_W-1:PULSE_COUNT_W] == HIST_PAGE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snapshot_rdata_r   <= '0;
      snapshot_elem_id_r <= '0;
    end else if (read_err_addr) begin
      snapshot_rdata_r   <= err_record_r.rdata;
      snapshot_elem_id_r <= err_record_r.elem_id;
    end
  end

  assign head_record = log_not_empty ? log_head : '0;

  always_comb begin
    read_word = '0;
    case (i_read_addr)
      REG_ERR_ADDR: begin
        read_word = address_word(
          err_record_r.addr,
          err_record_r.macro,
          err_record_r.op_index,
          err_record_r.fail_type,
          err_record_r.pulses,
          err_valid_r
        );
      end
      REG_ERR_DATA0: read_word = data_word(snapshot_rdata_r, 0);
      REG_ERR_DATA1: read_word = data_word(snapshot_rdata_r, 1);
      REG_ERR_DATA2: begin
        read_word = data_word(snapshot_rdata_r, 2);
        read_word[ELEMENT_ID_LSB+:ELEMENT_ID_W] = snapshot_elem_id_r;
      end
      REG_OVERFLOW: begin
        read_word[OVERFLOW_W-1:0] = log_overflow;
        read_word[SATURATED_BIT]  = log_saturated;
      end
      REG_LOG_ADDR: begin
        read_word = address_word(
          head_record.addr,
          head_record.macro,
          head_record.op_index,
          head_record.fail_type,
          head_record.pulses,
          log_not_empty
        );
      end
      REG_LOG_DATA0: read_word = data_word(head_record.rdata, 0);
      REG_LOG_DATA1: read_word = data_word(head_record.rdata, 1);
      REG_LOG_DATA2: begin
        read_word = data_word(head_record.rdata, 2);
        read_word[ELEMENT_ID_LSB+:ELEMENT_ID_W] = head_record.elem_id;
      end
      REG_LOG_EXP0:  read_word = data_word(head_record.expected, 0);
      REG_LOG_EXP1:  read_word = data_word(head_record.expected, 1);
      REG_LOG_EXP2:  read_word = data_word(head_record.expected, 2);
      default: begin
        if (read_hist) begin
          read_word[HIST_COUNTER_W-1:0] = hist_read_count;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_data_r <= '0;
    end else begin
      read_data_r <= i_read ? read_word : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_read_data   = read_data_r;
  assign o_busy        = s1_valid_r;
  assign o_halted      = halted_r;
  assign o_error       = error_r;
  assign o_done        = done_r;
  assign o_done_code   = done_code_r;
  assign o_log_count   = log_count;
  assign o_saturated   = log_saturated;
  assign o_fail        = fail_r;
  assign o_fail_record = err_record_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam logic [LOG_COUNT_W-1:0] COUNT_FULL   = LOG_COUNT_W'(LOG_DEPTH);
  localparam logic [ OVERFLOW_W-1:0] OVERFLOW_MAX = '1;
  // verilog_format: on

  // Fails are counted where they enter and again where they settle, the
  // second count taken from the change of log count and overflow counter.
  logic                          check_fail_in;
  int unsigned                   check_entered_r;
  int unsigned                   check_settled_r;
  int unsigned                   check_settled_now;
  int unsigned                   check_stored;
  int unsigned                   check_counted;
  logic                          check_dropped;
  logic        [LOG_COUNT_W-1:0] check_count_r;
  logic        [ OVERFLOW_W-1:0] check_overflow_r;
  logic                          check_push_r;
  logic                          check_pop_r;
  logic                          check_clear_r;

  assign check_fail_in = i_result_valid &&
      (((i_result.kind == RES_READ) && (i_result.rdata != i_result.expected)) ||
       ((i_result.kind == RES_PROGRAM) && i_result.fail) ||
       (i_result.kind inside {RES_ERASE, RES_OVER_ERASE, RES_REPAIRED, RES_TIMEOUT}));

  always_comb begin
    if (check_clear_r) begin
      check_stored  = int'(log_count);
      check_counted = int'(log_overflow);
    end else begin
      check_stored  = int'(log_count) + int'(check_pop_r && (check_count_r != '0)) - int'(check_count_r);
      check_counted = int'(log_overflow) - int'(check_overflow_r);
    end
    check_dropped = check_push_r && !check_clear_r && !check_pop_r &&
        (check_count_r == COUNT_FULL) && (check_overflow_r == OVERFLOW_MAX);
    check_settled_now = check_stored + check_counted + int'(check_dropped);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_entered_r  <= 0;
      check_settled_r  <= 0;
      check_count_r    <= '0;
      check_overflow_r <= '0;
      check_push_r     <= 1'b0;
      check_pop_r      <= 1'b0;
      check_clear_r    <= 1'b0;
    end else begin
      check_entered_r  <= check_entered_r + int'(check_fail_in);
      check_settled_r  <= check_settled_r + check_settled_now;
      check_count_r    <= log_count;
      check_overflow_r <= log_overflow;
      check_push_r     <= s1_fail_r;
      check_pop_r      <= i_log_pop;
      check_clear_r    <= i_log_clear;
    end
  end

  a_no_fail_lost_or_duplicated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_entered_r == check_settled_r + check_settled_now + int'(s1_fail_r))
  else $error("fail lost or duplicated between compare and log");

  a_settled_at_most_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_settled_now <= int'(check_push_r))
  else $error("one fail settled more than once");

  a_error_in_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result_valid && entering_fail && (i_result.kind != RES_REPAIRED) |=> ##1 o_error && err_valid_r)
  else $error("error not raised two cycles after a fail");

  a_done_in_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result_valid && (i_result.kind == RES_END) |=> ##1 o_done)
  else $error("done not raised two cycles after an end record");

  a_halted_needs_halt_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !halted_r && halted_nxt |-> i_halt_mode)
  else $error("halted set in continue mode");

  a_log_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_count <= COUNT_FULL)
  else $error("fail log count above depth");

endmodule
