// =============================================================================
// tb_sr_formal_bind.sv: proven scan and repair properties in simulation
// =============================================================================

module tb_sr_formal_bind
  import zmb_sn_pkg::*;
  import zmb_repair_pkg::*;
#(
    parameter int CHAIN_BITS = 27,
    parameter int T_FUSE_ACC = 4
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_node_rst_n,
    // Framing of the first three nodes
    input sn_word_t     i_reg_node_word,
    input header_t      i_reg_node_header,
    input logic         i_reg_node_error,
    input frame_t       i_reg_node_frame_words,
    input sn_word_t     i_chain_node_word,
    input header_t      i_chain_node_header,
    input logic         i_chain_node_error,
    input frame_t       i_chain_node_frame_words,
    input sn_word_t     i_core_node_word,
    input header_t      i_core_node_header,
    input logic         i_core_node_error,
    input frame_t       i_core_node_frame_words,
    // Repair chain
    input logic         i_access,
    input logic         i_node_shift,
    input logic         i_node_scan_in,
    input logic         i_node_capture,
    input logic         i_node_update,
    input logic         i_node_scan_out,
    input logic         i_chain_shift,
    input logic         i_chain_in,
    input logic         i_chain_out,
    input logic         i_chain_capture,
    input logic         i_chain_update,
    input logic         i_chain_clear,
    // Passes and fuse stream
    input logic         i_load_busy,
    input logic         i_load_idle_nxt,
    input logic         i_program_busy,
    input logic         i_program_idle_nxt,
    input logic         i_stream,
    input logic         i_stream_inflight,
    // Fuse requests and session
    input logic         i_req_valid,
    input fuse_op_e     i_req_op,
    input fuse_addr_t   i_req_addr,
    input fuse_addr_t   i_fuse_end,
    input repair_span_t i_session_end,
    // Fuse port
    input logic         i_fuse_read,
    input logic         i_fuse_pulse,
    input fuse_addr_t   i_fuse_addr,
    input logic         i_fuse_busy,
    input logic         i_repair_valid
);

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  // A node's parser follows the node before it by one cycle while both hold
  // the same FRAME_WORDS, which the specification requires
  logic past_node_rst_n_r;

  always_ff @(posedge i_clk) past_node_rst_n_r <= i_node_rst_n;

  property follows(sn_word_t word, header_t header, logic error, frame_t frame_words,
                   sn_word_t before_word, header_t before_header, logic before_error,
                   frame_t before_frame_words);
    @(posedge i_clk) disable iff (!i_node_rst_n)
      past_node_rst_n_r && frame_words == $past(before_frame_words) |->
      word == $past(before_word) && header == $past(before_header) && error == $past(before_error);
  endproperty

  a_chain_node_follows :
  assert property (follows(i_chain_node_word, i_chain_node_header, i_chain_node_error,
                           i_chain_node_frame_words, i_reg_node_word, i_reg_node_header,
                           i_reg_node_error, i_reg_node_frame_words))
  else $error("tb_sr_formal_bind: repair chain node framing differs from the register node");

  a_core_node_follows :
  assert property (follows(i_core_node_word, i_core_node_header, i_core_node_error,
                           i_core_node_frame_words, i_chain_node_word, i_chain_node_header,
                           i_chain_node_error, i_chain_node_frame_words))
  else $error("tb_sr_formal_bind: core node framing differs from the repair chain node");

  // ---------------------------------------------------------------------------
  // Chain ownership
  // ---------------------------------------------------------------------------
  a_node_owns_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_access |->
      i_chain_shift == i_node_shift && i_chain_in == i_node_scan_in &&
      i_chain_capture == i_node_capture && i_chain_update == i_node_update &&
      !i_chain_clear && i_node_scan_out == i_chain_out)
  else $error("tb_sr_formal_bind: chain strobes not the node's while access is held");

  a_node_kept_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_access |-> !i_node_scan_out)
  else $error("tb_sr_formal_bind: node sees the chain without access");

  // ---------------------------------------------------------------------------
  // Fuse stream between passes
  // ---------------------------------------------------------------------------
  // The last cycle of a pass counts as idle, because the stream flop and the
  // read in flight seen there are what the next command starts with
  a_stream_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_load_busy || i_load_idle_nxt) && (!i_program_busy || i_program_idle_nxt) |->
      !i_stream && !i_stream_inflight)
  else $error("tb_sr_formal_bind: fuse stream on or a stream read open with no pass running");

  // ---------------------------------------------------------------------------
  // Pulse addresses
  // ---------------------------------------------------------------------------
  a_pulse_request_in_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && i_req_op == FUSE_PULSE |->
      i_req_addr >= i_fuse_end && repair_span_t'(i_req_addr) < i_session_end)
  else $error("tb_sr_formal_bind: pulse request at fuse %0d outside the session [%0d, %0d)",
              i_req_addr, i_fuse_end, i_session_end);

  a_pulse_in_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fuse_pulse |-> i_fuse_addr >= i_fuse_end && repair_span_t'(i_fuse_addr) < i_session_end)
  else $error("tb_sr_formal_bind: pulse at fuse %0d outside the session [%0d, %0d)",
              i_fuse_addr, i_fuse_end, i_session_end);

  // ---------------------------------------------------------------------------
  // Autoload time
  // ---------------------------------------------------------------------------
  // The bound of the specification, with the chain clears standing for the
  // apply passes and the cycles of macro busy added, because the macro may
  // hold busy for as long as the watchdog allows
  int unsigned cycles;
  int unsigned reads;
  int unsigned clears;
  int unsigned busy_cycles;
  logic        loading;
  int unsigned limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading     <= 1'b1;
      cycles      <= 0;
      reads       <= 0;
      clears      <= 0;
      busy_cycles <= 0;
    end else if (loading) begin
      cycles <= cycles + 1;
      if (i_fuse_read) reads <= reads + 1;
      if (i_chain_clear) clears <= clears + 1;
      if (i_fuse_busy) busy_cycles <= busy_cycles + 1;
      if (i_repair_valid) loading <= 1'b0;
    end
  end

  assign limit = (105 * (CHAIN_BITS * clears + reads * (T_FUSE_ACC + 1))) / 100 + 64 + busy_cycles;

  // Checked when the autoload ends, because the apply passes that the bound
  // grants come after the check pass
  a_autoload_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loading && i_repair_valid |-> cycles <= limit)
  else $error("tb_sr_formal_bind: autoload ran %0d cycles, over its bound of %0d", cycles, limit);

endmodule

// Chain access, the pass and stream flags and the session end are taken from
// the controller by name, because no port or register shows them in every
// cycle
bind zmb_scan_repair_top tb_sr_formal_bind #(
    .CHAIN_BITS(N_SRAMS * SRAM_REPAIR_BITS),
    .T_FUSE_ACC(T_FUSE_ACC)
) u_sr_formal_bind (
    .i_clk                   (i_clk),
    .i_rst_n                 (i_rst_n),
    .i_node_rst_n            (node_rst_n),
    .i_reg_node_word         (u_reg_node.word),
    .i_reg_node_header       (u_reg_node.header),
    .i_reg_node_error        (u_reg_node.error_state),
    .i_reg_node_frame_words  (u_reg_node.frame_words_r),
    .i_chain_node_word       (u_chain_node.word),
    .i_chain_node_header     (u_chain_node.header),
    .i_chain_node_error      (u_chain_node.error),
    .i_chain_node_frame_words(u_chain_node.frame_words_r),
    .i_core_node_word        (gen_core[0].u_core_node.word),
    .i_core_node_header      (gen_core[0].u_core_node.header),
    .i_core_node_error       (gen_core[0].u_core_node.error),
    .i_core_node_frame_words (gen_core[0].u_core_node.frame_words_r),
    .i_access                (u_repair_ctrl.access_r),
    .i_node_shift            (node_shift),
    .i_node_scan_in          (node_scan_in),
    .i_node_capture          (node_capture),
    .i_node_update           (node_update),
    .i_node_scan_out         (node_scan_out),
    .i_chain_shift           (chain_shift),
    .i_chain_in              (chain_in),
    .i_chain_out             (chain_out),
    .i_chain_capture         (chain_capture),
    .i_chain_update          (chain_update),
    .i_chain_clear           (chain_clear),
    .i_load_busy             (u_repair_ctrl.load_busy),
    .i_load_idle_nxt         (u_repair_ctrl.load_idle_nxt),
    .i_program_busy          (u_repair_ctrl.program_busy),
    .i_program_idle_nxt      (u_repair_ctrl.program_idle_nxt),
    .i_stream                (u_repair_ctrl.stream_r),
    .i_stream_inflight       (u_repair_ctrl.stream_inflight),
    .i_req_valid             (fuse_req_valid),
    .i_req_op                (fuse_req_op),
    .i_req_addr              (fuse_req_addr),
    .i_fuse_end              (u_repair_ctrl.fuse_end),
    .i_session_end           (u_repair_ctrl.u_program.session_end_r),
    .i_fuse_read             (o_fuse_read),
    .i_fuse_pulse            (o_fuse_pulse),
    .i_fuse_addr             (o_fuse_addr),
    .i_fuse_busy             (i_fuse_busy),
    .i_repair_valid          (o_repair_valid)
);
