// =============================================================================
// zmb_repair_ctrl.sv: fuse repair autoload, program and chain ownership
// =============================================================================

module zmb_repair_ctrl
  import zmb_repair_pkg::*;
#(
    parameter int CHAIN_BITS = 864,
    parameter int FUSE_BITS  = 2048
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Register port
    input  logic              i_reg_write,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reads have no side effect
    input  logic              i_reg_read,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ 7:0] i_reg_addr,
    input  logic       [31:0] i_reg_wdata,
    output logic       [31:0] o_reg_rdata,
    output logic              o_reg_hit,
    // Repair chain node
    input  logic              i_node_shift,
    input  logic              i_node_scan_in,
    output logic              o_node_scan_out,
    input  logic              i_node_capture,
    input  logic              i_node_update,
    // Repair chain
    output logic              o_chain_shift,
    output logic              o_chain_in,
    input  logic              i_chain_out,
    output logic              o_chain_capture,
    output logic              o_chain_update,
    output logic              o_chain_clear,
    // Fuse sequencer
    output logic              o_req_valid,
    input  logic              i_req_ready,
    output fuse_op_e          o_req_op,
    output fuse_addr_t        o_req_addr,
    output logic              o_req_margin,
    input  logic              i_done,
    input  fuse_word_t        i_rdata,
    input  logic              i_timeout,
    output width_t            o_pulse_width,
    output width_t            o_prog_setup,
    output width_t            o_prog_hold,
    input  logic              i_prog_on,
    // Repair state
    output logic              o_repair_valid,
    output logic              o_repair_error
);

  // ---------------------------------------------------------------------------
  // State view
  // ---------------------------------------------------------------------------
  // Testbenches and proofs follow the passes through one state code, which
  // the parts' own states map onto
  typedef enum logic [4:0] {
    S_IDLE,
    S_LOAD_START,
    S_CHK_HEADER,
    S_CHK_PAYLOAD,
    S_CHK_END,
    S_APPLY_START,
    S_APPLY_HEADER,
    S_APPLY_EVAL,
    S_APPLY_PAYLOAD,
    S_APPLY_CRC,
    S_APPLY_CHECK,
    S_APPLY_FAIL,
    S_LOAD_CLEAR,
    S_LOAD_FINISH,
    S_READ,
    S_READ_WAIT,
    S_PRG_CAPTURE,
    S_PRG_SIZE,
    S_PRG_SIZE_EVAL,
    S_PRG_PULSE,
    S_PRG_VERIFY,
    S_PRG_RETRY,
    S_PRG_RETRY_WAIT,
    S_PRG_DRAIN,
    S_PRG_OFF,
    S_PRG_FINISH
  } state_e;

  localparam logic [4:0] READ_BASE = 5'(S_READ) - 5'd1;
  localparam logic [4:0] PROGRAM_BASE = 5'(S_PRG_CAPTURE) - 5'd1;

  state_e                        state_r;
  logic                          busy;
  logic              [      3:0] load_state;
  logic              [      3:0] program_state;
  logic              [      1:0] read_state;
  logic                          access_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Command and session bounds for the proofs
  logic              [CMD_W-1:0] status_cmd_r;
  repair_span_t                  last_start_r;
  repair_span_t                  last_length_r;
  repair_span_t                  remaining_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Parts
  // ---------------------------------------------------------------------------
  // Register file and commands
  logic                          load_start;
  logic                          program_start;
  logic              [      3:0] max_pulses;
  fuse_addr_t                    fuse_end;
  logic                          read_valid;
  fuse_addr_t                    read_addr;
  logic                          read_margin;

  // Load passes
  logic                          load_busy;
  logic                          load_idle_nxt;
  logic                          load_starting;
  logic                          load_restart;
  fuse_addr_t                    load_restart_addr;
  repair_word_addr_t             load_restart_last;
  logic                          load_stream_stop;
  repair_fill_t                  load_consume;
  logic                          load_shift;
  logic                          load_in;
  logic                          load_clear;
  logic                          load_update;
  logic                          counts_clear;
  logic                          passed_add;
  logic                          failed_add;
  logic                          header_error;
  logic                          list_full;
  logic                          apply_rerun;
  logic                          applied;
  fuse_addr_t                    applied_start;
  logic                          load_finish;
  result_e                       load_outcome;
  logic                          load_found;
  logic                          load_end_ok;
  logic                          load_fallback;
  fuse_addr_t                    load_end_addr;

  // Program passes
  logic                          program_busy;
  logic                          program_idle_nxt;
  logic                          program_restart;
  fuse_addr_t                    program_restart_addr;
  repair_word_addr_t             program_restart_last;
  logic                          program_restart_margin;
  logic                          program_stream_stop;
  repair_fill_t                  program_consume;
  logic                          program_valid;
  fuse_op_e                      program_op;
  fuse_addr_t                    program_addr;
  logic                          program_shift;
  logic                          program_in;
  logic                          program_capture;
  logic                          program_result_write;
  result_e                       program_result;
  logic                          fail_write;
  fuse_addr_t                    fail_addr;
  logic                          program_end_write;
  fuse_addr_t                    program_end_addr;

  // Decoder
  logic                          dec_start;
  logic                          dec_token_valid;
  logic                          dec_token_ready;
  logic                          dec_bit_valid;
  logic                          dec_bit;
  logic                          dec_complete;
  logic                          dec_error;
  logic                          applying;

  // Fuse stream
  logic                          stream_r;
  logic                          stream_on;
  logic              [     31:0] window;
  repair_fill_t                  fill;
  logic                          stream_inflight;
  logic                          stream_valid;
  fuse_addr_t                    stream_addr;
  logic                          stream_margin;
  logic                          restart;
  fuse_addr_t                    restart_addr;
  repair_word_addr_t             restart_last;
  logic                          restart_margin;
  repair_fill_t                  consume;

  // Fuse requests
  logic                          own_valid;
  logic                          req_pending_r;
  logic                          req_pending_nxt;
  logic                          accepted;
  logic                          timed_out;

  zmb_repair_regs #(
      .FUSE_BITS(FUSE_BITS)
  ) u_regs (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_reg_write           (i_reg_write),
      .i_reg_addr            (i_reg_addr),
      .i_reg_wdata           (i_reg_wdata),
      .o_reg_rdata           (o_reg_rdata),
      .o_reg_hit             (o_reg_hit),
      .o_pulse_width         (o_pulse_width),
      .o_prog_setup          (o_prog_setup),
      .o_prog_hold           (o_prog_hold),
      .o_max_pulses          (max_pulses),
      .o_fuse_end            (fuse_end),
      .o_load_start          (load_start),
      .o_program_start       (program_start),
      .o_busy                (busy),
      .o_read_state          (read_state),
      .o_access              (access_r),
      .o_status_cmd          (status_cmd_r),
      .i_load_busy           (load_busy),
      .i_load_idle_nxt       (load_idle_nxt),
      .i_program_busy        (program_busy),
      .i_program_idle_nxt    (program_idle_nxt),
      .i_load_starting       (load_starting),
      .i_counts_clear        (counts_clear),
      .i_passed_add          (passed_add),
      .i_failed_add          (failed_add),
      .i_header_error        (header_error),
      .i_list_full           (list_full),
      .i_apply_rerun         (apply_rerun),
      .i_applied             (applied),
      .i_applied_start       (applied_start),
      .i_load_finish         (load_finish),
      .i_load_outcome        (load_outcome),
      .i_load_found          (load_found),
      .i_load_end_ok         (load_end_ok),
      .i_load_fallback       (load_fallback),
      .i_load_end_addr       (load_end_addr),
      .i_program_result_write(program_result_write),
      .i_program_result      (program_result),
      .i_fail_write          (fail_write),
      .i_fail_addr           (fail_addr),
      .i_program_end_write   (program_end_write),
      .i_program_end_addr    (program_end_addr),
      .o_req_valid           (read_valid),
      .o_req_addr            (read_addr),
      .o_req_margin          (read_margin),
      .i_req_ready           (i_req_ready),
      .i_req_pending         (req_pending_r),
      .i_done                (i_done),
      .i_timeout             (i_timeout),
      .i_rdata               (i_rdata),
      .i_node_shift          (i_node_shift),
      .i_node_scan_in        (i_node_scan_in),
      .o_node_scan_out       (o_node_scan_out),
      .i_node_capture        (i_node_capture),
      .i_node_update         (i_node_update),
      .i_own_shift           (load_shift || program_shift),
      .i_own_in              (load_in || program_in),
      .i_own_capture         (program_capture),
      .i_own_update          (load_update),
      .i_own_clear           (load_clear),
      .o_chain_shift         (o_chain_shift),
      .o_chain_in            (o_chain_in),
      .i_chain_out           (i_chain_out),
      .o_chain_capture       (o_chain_capture),
      .o_chain_update        (o_chain_update),
      .o_chain_clear         (o_chain_clear),
      .o_repair_valid        (o_repair_valid),
      .o_repair_error        (o_repair_error)
  );

  zmb_repair_load #(
      .FUSE_BITS(FUSE_BITS)
  ) u_load (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (load_start),
      .o_busy           (load_busy),
      .o_idle_nxt       (load_idle_nxt),
      .o_starting       (load_starting),
      .o_state          (load_state),
      .o_last_start     (last_start_r),
      .o_last_length    (last_length_r),
      .o_remaining      (remaining_r),
      .i_window         (window),
      .i_fill           (fill),
      .i_inflight       (stream_inflight),
      .i_timed_out      (timed_out),
      .o_restart        (load_restart),
      .o_restart_addr   (load_restart_addr),
      .o_restart_last   (load_restart_last),
      .o_stream_stop    (load_stream_stop),
      .o_consume        (load_consume),
      .o_dec_start      (dec_start),
      .o_dec_token_valid(dec_token_valid),
      .o_applying       (applying),
      .i_dec_token_ready(dec_token_ready),
      .i_dec_bit_valid  (dec_bit_valid),
      .i_dec_bit        (dec_bit),
      .i_dec_complete   (dec_complete),
      .i_dec_error      (dec_error),
      .o_shift          (load_shift),
      .o_in             (load_in),
      .o_clear          (load_clear),
      .o_update         (load_update),
      .o_counts_clear   (counts_clear),
      .o_passed_add     (passed_add),
      .o_failed_add     (failed_add),
      .o_header_error   (header_error),
      .o_list_full      (list_full),
      .o_apply_rerun    (apply_rerun),
      .o_applied        (applied),
      .o_applied_start  (applied_start),
      .o_finish         (load_finish),
      .o_outcome        (load_outcome),
      .o_found          (load_found),
      .o_end_ok         (load_end_ok),
      .o_fallback       (load_fallback),
      .o_end_addr       (load_end_addr)
  );

  zmb_repair_program #(
      .CHAIN_BITS(CHAIN_BITS),
      .FUSE_BITS (FUSE_BITS)
  ) u_program (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (program_start),
      .o_busy          (program_busy),
      .o_idle_nxt      (program_idle_nxt),
      .o_state         (program_state),
      .i_max_pulses    (max_pulses),
      .i_fuse_end      (fuse_end),
      .i_window        (window),
      .i_fill          (fill),
      .i_inflight      (stream_inflight),
      .o_restart       (program_restart),
      .o_restart_addr  (program_restart_addr),
      .o_restart_last  (program_restart_last),
      .o_restart_margin(program_restart_margin),
      .o_stream_stop   (program_stream_stop),
      .o_consume       (program_consume),
      .o_req_valid     (program_valid),
      .o_req_op        (program_op),
      .o_req_addr      (program_addr),
      .i_req_ready     (i_req_ready),
      .i_req_pending   (req_pending_r),
      .i_done          (i_done),
      .i_timeout       (i_timeout),
      .i_prog_on       (i_prog_on),
      .o_shift         (program_shift),
      .o_in            (program_in),
      .i_chain_out     (i_chain_out),
      .o_capture       (program_capture),
      .o_result_write  (program_result_write),
      .o_result        (program_result),
      .o_fail_write    (fail_write),
      .o_fail_addr     (fail_addr),
      .o_end_write     (program_end_write),
      .o_end_addr      (program_end_addr)
  );

  zmb_repair_decoder #(
      .CHAIN_BITS(CHAIN_BITS)
  ) u_decoder (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (dec_start),
      .i_count_only    (!applying),
      .i_token_valid   (dec_token_valid),
      .i_token         (window[TOKEN_W-1:0]),
      .i_restart       (restart),
      .i_restart_addr  (restart_addr),
      .i_restart_last  (restart_last),
      .i_restart_margin(restart_margin),
      .i_stream_on     (stream_r),
      .i_consume       (consume),
      .o_read_valid    (stream_valid),
      .o_read_addr     (stream_addr),
      .o_read_margin   (stream_margin),
      .i_read_ready    (i_req_ready && !own_valid),
      .i_done          (i_done),
      .i_timeout       (i_timeout),
      .i_rdata         (i_rdata),
      .o_window        (window),
      .o_fill          (fill),
      .o_inflight      (stream_inflight),
      .o_token_ready   (dec_token_ready),
      .o_bit_valid     (dec_bit_valid),
      .o_bit           (dec_bit),
      .o_complete      (dec_complete),
      .o_error         (dec_error)
  );

  // ---------------------------------------------------------------------------
  // Fuse stream
  // ---------------------------------------------------------------------------
  // One pass at a time drives the stream, so the controls are ORed
  assign restart = load_restart || program_restart;
  assign restart_addr = load_restart_addr | program_restart_addr;
  assign restart_last = load_restart_last | program_restart_last;
  assign restart_margin = program_restart_margin;
  assign consume = load_consume | program_consume;

  // The stream runs from a restart until its pass turns it off
  assign stream_on = restart || (stream_r && !load_stream_stop && !program_stream_stop && !timed_out);

  // ---------------------------------------------------------------------------
  // Fuse requests
  // ---------------------------------------------------------------------------
  // At most one request is outstanding, because the sequencer takes the next
  // one no earlier than the cycle of the last one's done. The passes' own
  // requests go ahead of the stream reads, which wait while they run.
  assign own_valid = read_valid || program_valid;

  always_comb begin
    if (read_valid) begin
      o_req_valid  = 1'b1;
      o_req_op     = FUSE_READ;
      o_req_addr   = read_addr;
      o_req_margin = read_margin;
    end else if (program_valid) begin
      o_req_valid  = 1'b1;
      o_req_op     = program_op;
      o_req_addr   = program_addr;
      o_req_margin = 1'b0;
    end else begin
      o_req_valid  = stream_valid;
      o_req_op     = FUSE_READ;
      o_req_addr   = stream_addr;
      o_req_margin = stream_margin;
    end
  end

  assign accepted = o_req_valid && i_req_ready;
  assign timed_out = i_done && i_timeout;
  assign req_pending_nxt = (req_pending_r && !i_done) || (accepted && own_valid);

  // One part runs at a time
  always_comb begin
    state_r = state_e'(5'(load_state));
    if (read_state != '0) state_r = state_e'(READ_BASE + 5'(read_state));
    if (program_state != '0) state_r = state_e'(PROGRAM_BASE + 5'(program_state));
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pending_r <= 1'b0;
      stream_r      <= 1'b0;
    end else begin
      req_pending_r <= req_pending_nxt;
      stream_r      <= stream_on;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_busy && program_busy));

  a_busy_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy == (state_r != S_IDLE));

  a_access_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access_r |-> (state_r inside {S_IDLE, S_READ, S_READ_WAIT}));

  a_one_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_valid && program_valid));

  a_no_wrapped_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> (32'(o_req_addr) < FUSE_BITS));

  a_one_request_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(stream_inflight && req_pending_r));

  a_stream_off_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !load_busy && !program_busy |-> !stream_r && !stream_inflight);

endmodule
