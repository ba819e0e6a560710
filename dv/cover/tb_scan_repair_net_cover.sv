// =============================================================================
// tb_scan_repair_net_cover.sv: scan network cover points of the top
// =============================================================================

module tb_scan_repair_net_cover
  import zmb_sn_pkg::*;
#(
    parameter int BUS_WIDTH = 16
) (
    input logic                clk,
    input logic                block_rst_n,
    input logic                network_rst_n,
    input logic                valid,
    input sn_word_t            word,
    input header_t             header_nxt,
    input header_t             header,
    input logic                in_header,
    input frame_t              position,
    input logic                addr_word,
    input logic                error,
    input logic [STATUS_W-1:0] reg_status,
    input logic [STATUS_W-1:0] chain_status,
    input logic [STATUS_W-1:0] core_status
);

  // ---------------------------------------------------------------------------
  // Packet types at each bus width
  // ---------------------------------------------------------------------------
  // Headers are taken from the register node, which is first on the bus
  logic decoded;

  assign decoded = block_rst_n && network_rst_n && word.header_last && type_known(header_nxt.ptype)
                   && header_ok(header_nxt);

  cover_write_w8 :
  cover property (@(posedge clk) BUS_WIDTH == 8 && decoded && header_nxt.ptype == PKT_WRITE);
  cover_read_w8 :
  cover property (@(posedge clk) BUS_WIDTH == 8 && decoded && header_nxt.ptype == PKT_READ);
  cover_scan_w8 :
  cover property (@(posedge clk) BUS_WIDTH == 8 && decoded && header_nxt.ptype == PKT_SCAN);
  cover_capture_w8 :
  cover property (@(posedge clk) BUS_WIDTH == 8 && decoded && header_nxt.ptype == PKT_CAPTURE);
  cover_update_w8 :
  cover property (@(posedge clk) BUS_WIDTH == 8 && decoded && header_nxt.ptype == PKT_UPDATE);

  cover_write_w16 :
  cover property (@(posedge clk) BUS_WIDTH == 16 && decoded && header_nxt.ptype == PKT_WRITE);
  cover_read_w16 :
  cover property (@(posedge clk) BUS_WIDTH == 16 && decoded && header_nxt.ptype == PKT_READ);
  cover_scan_w16 :
  cover property (@(posedge clk) BUS_WIDTH == 16 && decoded && header_nxt.ptype == PKT_SCAN);
  cover_capture_w16 :
  cover property (@(posedge clk) BUS_WIDTH == 16 && decoded && header_nxt.ptype == PKT_CAPTURE);
  cover_update_w16 :
  cover property (@(posedge clk) BUS_WIDTH == 16 && decoded && header_nxt.ptype == PKT_UPDATE);

  cover_write_w32 :
  cover property (@(posedge clk) BUS_WIDTH == 32 && decoded && header_nxt.ptype == PKT_WRITE);
  cover_read_w32 :
  cover property (@(posedge clk) BUS_WIDTH == 32 && decoded && header_nxt.ptype == PKT_READ);
  cover_scan_w32 :
  cover property (@(posedge clk) BUS_WIDTH == 32 && decoded && header_nxt.ptype == PKT_SCAN);
  cover_capture_w32 :
  cover property (@(posedge clk) BUS_WIDTH == 32 && decoded && header_nxt.ptype == PKT_CAPTURE);
  cover_update_w32 :
  cover property (@(posedge clk) BUS_WIDTH == 32 && decoded && header_nxt.ptype == PKT_UPDATE);

  // ---------------------------------------------------------------------------
  // Failing headers
  // ---------------------------------------------------------------------------
  logic header_end;

  assign header_end = block_rst_n && network_rst_n && word.header_last;

  cover_header_reserved_type :
  cover property (@(posedge clk) header_end && header_ok(header_nxt) &&
                  !type_known(header_nxt.ptype));
  cover_header_check_fail :
  cover property (@(posedge clk) header_end && !header_ok(header_nxt));

  // ---------------------------------------------------------------------------
  // Node refusals
  // ---------------------------------------------------------------------------
  logic [STATUS_W-1:0] any_status;

  assign any_status = reg_status | chain_status | core_status;

  cover_node_write_refused :
  cover property (@(posedge clk) block_rst_n && any_status[STATUS_WRITE_REFUSED]);
  cover_node_read_refused :
  cover property (@(posedge clk) block_rst_n && any_status[STATUS_READ_REFUSED]);
  cover_node_capture_short :
  cover property (@(posedge clk) block_rst_n && any_status[STATUS_CAPTURE_SHORT]);
  cover_node_slot_outside :
  cover property (@(posedge clk) block_rst_n && any_status[STATUS_SLOT_OUTSIDE]);

  // ---------------------------------------------------------------------------
  // Each reset against the word that it cuts
  // ---------------------------------------------------------------------------
  // In the first cycle of a reset the parser still holds the state from
  // before it, which names the next word of the open packet. A header counts
  // when the reset cuts it after its first bus word or drops one of its words.
  logic both_high_r;

  always_ff @(posedge clk) begin
    both_high_r <= block_rst_n && network_rst_n;
  end

  logic block_start;
  logic network_start;
  logic at_header;
  logic at_address;
  logic at_data;
  logic at_frame;
  logic at_filler;

  assign block_start   = both_high_r && !block_rst_n && network_rst_n && !error;
  assign network_start = both_high_r && block_rst_n && !network_rst_n && !error;

  assign at_header  = in_header && (position != '0 || valid);
  assign at_address = !in_header && addr_word;
  assign at_data    = !in_header && !addr_word && header.ptype inside {PKT_WRITE, PKT_READ};
  assign at_frame   = !in_header && header.ptype == PKT_SCAN;
  assign at_filler  = !in_header && header.ptype inside {PKT_CAPTURE, PKT_UPDATE};

  cover_block_reset_header :
  cover property (@(posedge clk) block_start && at_header);
  cover_block_reset_address :
  cover property (@(posedge clk) block_start && at_address);
  cover_block_reset_data :
  cover property (@(posedge clk) block_start && at_data);
  cover_block_reset_frame :
  cover property (@(posedge clk) block_start && at_frame);
  cover_block_reset_filler :
  cover property (@(posedge clk) block_start && at_filler);

  cover_network_reset_header :
  cover property (@(posedge clk) network_start && at_header);
  cover_network_reset_address :
  cover property (@(posedge clk) network_start && at_address);
  cover_network_reset_data :
  cover property (@(posedge clk) network_start && at_data);
  cover_network_reset_frame :
  cover property (@(posedge clk) network_start && at_frame);
  cover_network_reset_filler :
  cover property (@(posedge clk) network_start && at_filler);

endmodule

bind zmb_scan_repair_top tb_scan_repair_net_cover #(
    .BUS_WIDTH(BUS_WIDTH)
) u_net_cover (
    .clk          (i_clk),
    .block_rst_n  (i_rst_n),
    .network_rst_n(i_sn_rst_n),
    .valid        (i_sn_valid),
    .word         (u_reg_node.u_parser.o_word),
    .header_nxt   (u_reg_node.u_parser.o_header_nxt),
    .header       (u_reg_node.u_parser.o_header),
    .in_header    (u_reg_node.u_parser.in_header_r),
    .position     (u_reg_node.u_parser.position_r),
    .addr_word    (u_reg_node.u_parser.addr_word_r),
    .error        (u_reg_node.u_parser.o_error),
    .reg_status   (u_reg_node.status_r),
    .chain_status (u_chain_node.status_r),
    .core_status  (gen_core[0].u_core_node.status_r)
);
