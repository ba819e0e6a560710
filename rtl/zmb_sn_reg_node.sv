// =============================================================================
// zmb_sn_reg_node.sv: scan network node with an instrument register port
// =============================================================================

module zmb_sn_reg_node
  import zmb_sn_pkg::*;
#(
    parameter int BUS_WIDTH    = 16,
    parameter int NODE_ADDRESS = 0
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_sn_valid,
    input  logic             [BUS_WIDTH-1:0] i_sn_data,
    input  logic                             i_sn_error,
    output logic                             o_sn_valid,
    output logic             [BUS_WIDTH-1:0] o_sn_data,
    output logic                             o_sn_error,
    output logic                             o_reg_write,
    output logic                             o_reg_read,
    output instrument_addr_t                 o_reg_addr,
    output word_t                            o_reg_wdata,
    input  word_t                            i_reg_rdata,
    input  logic                             i_reg_hit
);

  // verilog_format: off
  localparam int                  HW                = WORD_W / BUS_WIDTH;
  localparam int                  REST_W            = WORD_W - BUS_WIDTH;
  localparam int                  REGION_W          = REG_ADDR_W - INSTRUMENT_W;
  localparam logic [REGION_W-1:0] REGION_NODE       = NODE_ID[REG_ADDR_W-1:INSTRUMENT_W];
  localparam logic [REGION_W-1:0] REGION_INSTRUMENT = INSTRUMENT_BASE[REG_ADDR_W-1:INSTRUMENT_W];
  localparam node_addr_t          OWN_ADDRESS       = NODE_ADDR_W'(NODE_ADDRESS);
  localparam frame_t              FRAME_WORDS_RESET = frame_t'(1);
  localparam node_id_t            ID_VALUE          = '{
      bus_width:  8'(BUS_WIDTH),
      max_chains: 8'd0,
      reserved:   2'b00,
      node_addr:  OWN_ADDRESS,
      kind:       KIND_REGISTER
  };
  // verilog_format: on

  if (BUS_WIDTH != 8 && BUS_WIDTH != 16 && BUS_WIDTH != 32) begin : gen_width_check
    $error("zmb_sn_reg_node: BUS_WIDTH must be 8, 16 or 32");
  end

  if (NODE_ADDRESS < 0 || NODE_ADDRESS >= int'(BROADCAST)) begin : gen_address_check
    $error("zmb_sn_reg_node: NODE_ADDRESS must be 0 to 62");
  end

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  // Frame, count and index fields are not needed by a register node
  /* verilator lint_off UNUSEDSIGNAL */
  sn_word_t word;
  header_t  header_nxt;
  header_t  header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     error_set;
  logic     error_state;
  frame_t   frame_words_r;

  zmb_sn_parser #(
      .BUS_WIDTH(BUS_WIDTH)
  ) u_parser (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_sn_valid),
      .i_data       (i_sn_data),
      .i_frame_words(frame_words_r),
      .o_word       (word),
      .o_header_nxt (header_nxt),
      .o_header     (header),
      .o_error_set  (error_set),
      .o_error      (error_state)
  );

  // ---------------------------------------------------------------------------
  // Packet decode
  // ---------------------------------------------------------------------------
  // The access kind of a packet is decided once, as its header passes, so the
  // payload strobes need only the word flags and two flops.
  logic header_good;
  logic for_this_node;
  logic write_packet_r;
  logic write_packet_nxt;
  logic read_packet_r;
  logic read_packet_nxt;
  logic for_every_node;
  logic read_broadcast;

  assign header_good    = i_rst_n && word.header_last && !error_set;
  assign for_this_node  = header_nxt.addr == OWN_ADDRESS;
  assign for_every_node = header_nxt.addr == BROADCAST;
  assign read_broadcast = header_good && header_nxt.ptype == PKT_READ && for_every_node;

  always_comb begin
    write_packet_nxt = write_packet_r;
    read_packet_nxt  = read_packet_r;
    if (header_good) begin
      write_packet_nxt = header_nxt.ptype == PKT_WRITE && (for_this_node || for_every_node);
      read_packet_nxt  = header_nxt.ptype == PKT_READ && for_this_node;
    end
  end

  // ---------------------------------------------------------------------------
  // Word assembly and register address
  // ---------------------------------------------------------------------------
  logic          data_word;
  logic          address_last;
  logic          write_strobe;
  logic          read_strobe;
  logic          placeholder;
  logic          word_done;
  word_t         whole_word;
  /* verilator lint_off UNUSEDSIGNAL */
  address_word_t address_word;
  /* verilator lint_on UNUSEDSIGNAL */
  reg_addr_t     addr_r;
  reg_addr_t     addr_nxt;
  logic          increment_r;
  logic          increment_nxt;

  assign data_word    = word.payload && !word.addr_word;
  assign address_last = word.addr_word && word.sub_last && (write_packet_r || read_packet_r);
  assign write_strobe = data_word && word.sub_last && write_packet_r;
  assign read_strobe  = data_word && word.sub_first && read_packet_r;
  assign placeholder  = data_word && read_packet_r;
  assign word_done    = data_word && word.sub_last && (write_packet_r || read_packet_r);

  // Earlier bus words of a 32-bit word shift in from the top, so the whole
  // word is ready, least significant part first, when its last word arrives
  if (HW > 1) begin : gen_assembly
    logic [REST_W-1:0] assembly_r;
    logic [REST_W-1:0] assembly_nxt;

    always_comb begin
      assembly_nxt = assembly_r;
      if (i_sn_valid) begin
        assembly_nxt = REST_W'({i_sn_data, assembly_r} >> BUS_WIDTH);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        assembly_r <= '0;
      end else begin
        assembly_r <= assembly_nxt;
      end
    end

    assign whole_word = {i_sn_data, assembly_r};
  end else begin : gen_no_assembly
    assign whole_word = i_sn_data;
  end

  assign address_word = address_word_t'(whole_word);

  always_comb begin
    addr_nxt      = addr_r;
    increment_nxt = increment_r;
    if (address_last) begin
      addr_nxt      = address_word.addr;
      increment_nxt = address_word.increment;
    end else if (word_done && increment_r) begin
      addr_nxt = addr_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic             [REGION_W-1:0] region;
  instrument_addr_t                offset;
  logic                            at_instrument;
  logic                            at_id;
  logic                            at_status;
  logic                            at_frame_words;

  assign region         = addr_r[REG_ADDR_W-1:INSTRUMENT_W];
  assign offset         = addr_r[INSTRUMENT_W-1:0];
  assign at_instrument  = region == REGION_INSTRUMENT;
  assign at_id          = region == REGION_NODE && offset == NODE_ID[INSTRUMENT_W-1:0];
  assign at_status      = region == REGION_NODE && offset == NODE_STATUS[INSTRUMENT_W-1:0];
  assign at_frame_words = region == REGION_NODE && offset == NODE_FRAME_WORDS[INSTRUMENT_W-1:0];

  // ---------------------------------------------------------------------------
  // Node registers
  // ---------------------------------------------------------------------------
  logic   [STATUS_W-1:0] status_r;
  logic   [STATUS_W-1:0] status_nxt;
  logic   [STATUS_W-1:0] status_set;
  logic   [STATUS_W-1:0] status_clear;
  frame_t                frame_words_nxt;
  logic                  write_refused;

  // ID and every other node address refuse, FRAME_WORDS refuses 0
  always_comb begin
    write_refused = 1'b1;
    if (at_instrument) begin
      write_refused = !i_reg_hit;
    end else if (at_status) begin
      write_refused = 1'b0;
    end else if (at_frame_words) begin
      write_refused = whole_word[FRAME_W-1:0] == '0;
    end
  end

  assign status_clear = (write_strobe && at_status) ? whole_word[STATUS_W-1:0] : '0;

  always_comb begin
    status_set                       = '0;
    status_set[STATUS_WRITE_REFUSED] = write_strobe && write_refused;
    status_set[STATUS_READ_REFUSED]  = read_broadcast;
  end

  // An event in the cycle of a clearing write keeps its bit set
  assign status_nxt = (status_r & ~status_clear) | status_set;

  always_comb begin
    frame_words_nxt = frame_words_r;
    if (write_strobe && at_frame_words && !write_refused) begin
      frame_words_nxt = whole_word[FRAME_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // The instrument data is taken once, at the first bus word of a placeholder,
  // into the output word and the hold register. Later bus words of the same
  // placeholder come from the hold register, so the instrument read path
  // stays one mux deep.
  word_t                 read_value;
  logic  [BUS_WIDTH-1:0] placeholder_data;

  always_comb begin
    read_value = '0;
    if (at_instrument) begin
      read_value = i_reg_hit ? i_reg_rdata : '0;
    end else if (at_id) begin
      read_value = ID_VALUE;
    end else if (at_status) begin
      read_value = WORD_W'(status_r);
    end else if (at_frame_words) begin
      read_value = WORD_W'(frame_words_r);
    end
  end

  if (HW > 1) begin : gen_hold
    logic [REST_W-1:0] hold_r;
    logic [REST_W-1:0] hold_nxt;

    always_comb begin
      hold_nxt = hold_r;
      if (read_strobe) begin
        hold_nxt = read_value[WORD_W-1:BUS_WIDTH];
      end else if (placeholder) begin
        hold_nxt = REST_W'({{BUS_WIDTH{1'b0}}, hold_r} >> BUS_WIDTH);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_r <= '0;
      end else begin
        hold_r <= hold_nxt;
      end
    end

    assign placeholder_data = word.sub_first ? read_value[BUS_WIDTH-1:0] : hold_r[BUS_WIDTH-1:0];
  end else begin : gen_no_hold
    assign placeholder_data = read_value;
  end

  // ---------------------------------------------------------------------------
  // Bus output
  // ---------------------------------------------------------------------------
  logic                 out_valid_r;
  logic [BUS_WIDTH-1:0] out_data_r;
  logic [BUS_WIDTH-1:0] out_data_nxt;
  logic                 out_error_r;
  logic                 out_error_nxt;

  assign out_data_nxt  = placeholder ? placeholder_data : i_sn_data;
  assign out_error_nxt = i_sn_error || error_state || error_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r    <= 1'b0;
      out_data_r     <= '0;
      out_error_r    <= 1'b0;
      write_packet_r <= 1'b0;
      read_packet_r  <= 1'b0;
      addr_r         <= '0;
      increment_r    <= 1'b0;
      status_r       <= '0;
      frame_words_r  <= FRAME_WORDS_RESET;
    end else begin
      out_valid_r    <= i_sn_valid;
      out_data_r     <= out_data_nxt;
      out_error_r    <= out_error_nxt;
      write_packet_r <= write_packet_nxt;
      read_packet_r  <= read_packet_nxt;
      addr_r         <= addr_nxt;
      increment_r    <= increment_nxt;
      status_r       <= status_nxt;
      frame_words_r  <= frame_words_nxt;
    end
  end

  assign o_sn_valid  = out_valid_r;
  assign o_sn_data   = out_data_r;
  assign o_sn_error  = out_error_r;

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------
  // The strobes are combinational from the bus input, so they are gated with
  // the reset to keep the instrument quiet in every cycle of a reset.
  assign o_reg_write = i_rst_n && write_strobe && at_instrument;
  assign o_reg_read  = i_rst_n && read_strobe && at_instrument;
  assign o_reg_addr  = offset;
  assign o_reg_wdata = whole_word;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_strobes_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_reg_write && !o_reg_read)
  else $error("register strobe while the node is in reset");

  a_strobes_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_reg_write && o_reg_read))
  else $error("register write and read in one cycle");

  a_quiet_in_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    error_state |-> !o_reg_write && !o_reg_read && status_nxt == status_r
        && frame_words_nxt == frame_words_r)
  else $error("register access in the error state");

  a_error_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_state |=> error_state)
  else $error("error state left without a reset");

  a_error_line_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sn_error |=> o_sn_error)
  else $error("error line fell without a reset");

  a_valid_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_sn_valid == $past(i_sn_valid))
  else $error("bus valid not forwarded after one cycle");

  a_data_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sn_valid && !placeholder |=> o_sn_data == $past(
      i_sn_data
  ))
  else $error("bus word other than a placeholder changed");

  a_strobes_on_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reg_write || o_reg_read |-> i_sn_valid && data_word && !error_state)
  else $error("register strobe outside a payload data word");

  a_packet_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word.payload |-> write_packet_r == (header.ptype == PKT_WRITE
        && (header.addr == OWN_ADDRESS || header.addr == BROADCAST))
        && read_packet_r == (header.ptype == PKT_READ && header.addr == OWN_ADDRESS))
  else $error("access kind differs from the header of the packet");

  a_frame_words_not_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_words_r != '0)
  else $error("FRAME_WORDS holds 0");

  a_only_node_status_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !status_r[STATUS_CAPTURE_SHORT] && !status_r[STATUS_SLOT_OUTSIDE])
  else $error("scan node status bit set in a register node");

endmodule
