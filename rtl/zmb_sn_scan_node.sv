// =============================================================================
// zmb_sn_scan_node.sv: scan network node driving the chains of one core
// =============================================================================

module zmb_sn_scan_node
  import zmb_sn_pkg::*;
#(
    parameter int BUS_WIDTH    = 16,
    parameter int NODE_ADDRESS = 2,
    parameter int MAX_CHAINS   = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_sn_valid,
    input  logic [ BUS_WIDTH-1:0] i_sn_data,
    input  logic                  i_sn_error,
    output logic                  o_sn_valid,
    output logic [ BUS_WIDTH-1:0] o_sn_data,
    output logic                  o_sn_error,
    output logic                  o_scan_enable,
    output logic                  o_shift,
    output logic                  o_capture,
    output logic                  o_update,
    output logic [MAX_CHAINS-1:0] o_scan_in,
    input  logic [MAX_CHAINS-1:0] i_scan_out
);

  // verilog_format: off
  localparam int         HW        = WORD_W / BUS_WIDTH;
  localparam int         ACC_W     = WORD_W - BUS_WIDTH;
  localparam int         LANE_W    = $clog2(BUS_WIDTH);
  localparam int         SUM_W     = 9;
  localparam node_addr_t OWN_ADDR  = node_addr_t'(NODE_ADDRESS);
  localparam node_id_t   ID_VALUE  = '{
      bus_width:  8'(BUS_WIDTH),
      max_chains: 8'(MAX_CHAINS),
      reserved:   2'd0,
      node_addr:  node_addr_t'(NODE_ADDRESS),
      kind:       KIND_SCAN
  };
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  // The check bits, the registered header outside the assertions and, at
  // BUS_WIDTH 32, the bus word position go unused
  /* verilator lint_off UNUSEDSIGNAL */
  sn_word_t word;
  header_t  header_nxt;
  header_t  header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     error_set;
  logic     error;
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
      .o_error      (error)
  );

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  frame_t                     frame_words_nxt;
  logic                       enable_r;
  logic                       enable_nxt;
  slot_t                      slot_r;
  slot_t                      slot_nxt;
  count_t                     capture_at_r;
  count_t                     capture_at_nxt;
  logic      [  STATUS_W-1:0] status_r;
  logic      [  STATUS_W-1:0] status_nxt;

  logic                       write_active_r;
  logic                       write_active_nxt;
  logic                       read_active_r;
  logic                       read_active_nxt;
  logic                       scan_active_r;
  logic                       scan_active_nxt;
  logic                       slot_next_r;
  logic                       slot_next_nxt;
  logic                       capture_active_r;
  logic                       capture_active_nxt;
  logic                       strobe_due_r;
  logic                       strobe_due_nxt;
  logic                       update_active_r;
  logic                       update_active_nxt;

  reg_addr_t                  reg_addr_r;
  reg_addr_t                  reg_addr_nxt;
  logic                       increment_r;
  logic                       increment_nxt;
  word_t                      hold_r;
  word_t                      hold_nxt;

  logic      [MAX_CHAINS-1:0] chain_mask_r;
  logic      [MAX_CHAINS-1:0] chain_mask_nxt;
  logic      [ BUS_WIDTH-1:0] lane_mask_r;
  logic      [ BUS_WIDTH-1:0] lane_mask_nxt;

  logic                       window_r;
  logic                       window_nxt;
  logic                       scan_enable_r;
  logic                       scan_enable_nxt;
  logic                       capture_r;
  logic                       capture_nxt;
  logic                       update_r;
  logic                       update_nxt;

  logic                       sn_valid_r;
  logic      [ BUS_WIDTH-1:0] sn_data_r;
  logic      [ BUS_WIDTH-1:0] sn_data_nxt;
  logic                       sn_error_r;

  // ---------------------------------------------------------------------------
  // Header decode
  // ---------------------------------------------------------------------------
  logic                       decode;
  logic                       for_node;
  logic                       for_all;
  logic                       slot_inside;
  logic                       scan_frames;
  logic      [     COUNT_W:0] strobe_need;

  assign decode      = word.header_last && !error_set;
  assign for_node    = (header_nxt.addr == OWN_ADDR);
  assign for_all     = (header_nxt.addr == BROADCAST);
  assign slot_inside = (slot_r.word < frame_words_r);
  assign scan_frames = (header_nxt.ptype == PKT_SCAN) && enable_r && (header_nxt.count != '0);
  assign strobe_need = {1'b0, capture_at_r} + (COUNT_W + 1)'(2);

  always_comb begin
    write_active_nxt   = write_active_r;
    read_active_nxt    = read_active_r;
    scan_active_nxt    = scan_active_r;
    capture_active_nxt = capture_active_r;
    strobe_due_nxt     = strobe_due_r;
    update_active_nxt  = update_active_r;
    if (decode) begin
      write_active_nxt   = (header_nxt.ptype == PKT_WRITE) && (for_node || for_all);
      read_active_nxt    = (header_nxt.ptype == PKT_READ) && for_node;
      scan_active_nxt    = scan_frames && slot_inside;
      capture_active_nxt = (header_nxt.ptype == PKT_CAPTURE) && (for_node || for_all) && enable_r;
      strobe_due_nxt     = ({1'b0, header_nxt.count} >= strobe_need);
      update_active_nxt  = (header_nxt.ptype == PKT_UPDATE) && (for_node || for_all) && enable_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  word_t value;
  word_t read_value;
  logic  data_word;
  logic  write_now;
  logic  read_now;
  logic  write_refused;
  logic  slot_refused;

  if (HW > 1) begin : gen_parts
    logic [ACC_W-1:0] parts_r;
    logic [ACC_W-1:0] parts_nxt;

    // Earlier bus words of a 32-bit payload word, lowest first
    always_comb begin
      parts_nxt = parts_r;
      if (word.payload) begin
        parts_nxt = ACC_W'({i_sn_data, parts_r} >> BUS_WIDTH);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        parts_r <= '0;
      end else begin
        parts_r <= parts_nxt;
      end
    end

    assign value = word_t'({i_sn_data, parts_r});
  end else begin : gen_whole
    assign value = word_t'(i_sn_data);
  end

  assign data_word = word.payload && !word.addr_word;
  assign write_now = data_word && word.sub_last && write_active_r;
  assign read_now = data_word && word.sub_first && read_active_r;

  assign slot_refused = (value[23:16] == 8'd0) || (value[23:16] > 8'(MAX_CHAINS)) ||
      ({1'b0, value[15:8]} + {1'b0, value[23:16]} > SUM_W'(BUS_WIDTH));

  always_comb begin
    unique case (reg_addr_r)
      NODE_ID:          read_value = word_t'(ID_VALUE);
      NODE_STATUS:      read_value = word_t'(status_r);
      NODE_FRAME_WORDS: read_value = word_t'(frame_words_r);
      NODE_ENABLE:      read_value = word_t'(enable_r);
      NODE_SLOT:        read_value = word_t'(slot_r);
      NODE_CAPTURE_AT:  read_value = word_t'(capture_at_r);
      default:          read_value = '0;
    endcase
  end

  always_comb begin
    unique case (reg_addr_r)
      NODE_STATUS:      write_refused = 1'b0;
      NODE_FRAME_WORDS: write_refused = (value[FRAME_W-1:0] == '0);
      NODE_ENABLE:      write_refused = 1'b0;
      NODE_SLOT:        write_refused = slot_refused;
      NODE_CAPTURE_AT:  write_refused = 1'b0;
      default:          write_refused = 1'b1;
    endcase
  end

  always_comb begin
    frame_words_nxt = frame_words_r;
    enable_nxt      = enable_r;
    slot_nxt        = slot_r;
    capture_at_nxt  = capture_at_r;
    status_nxt      = status_r;
    reg_addr_nxt    = reg_addr_r;
    increment_nxt   = increment_r;
    hold_nxt        = hold_r;

    // Address word, then one step per data word
    if (word.addr_word && word.sub_last) begin
      reg_addr_nxt  = value[REG_ADDR_W-1:0];
      increment_nxt = value[REG_ADDR_W];
    end else if (data_word && word.sub_last && increment_r) begin
      reg_addr_nxt = reg_addr_r + 1'b1;
    end

    if (read_now) begin
      hold_nxt = read_value;
    end

    if (write_now && !write_refused) begin
      unique case (reg_addr_r)
        NODE_STATUS:      status_nxt = status_r & ~value[STATUS_W-1:0];
        NODE_FRAME_WORDS: frame_words_nxt = value[FRAME_W-1:0];
        NODE_ENABLE:      enable_nxt = value[0];
        NODE_SLOT:        slot_nxt = slot_t'(value[$bits(slot_t)-1:0]);
        NODE_CAPTURE_AT:  capture_at_nxt = value[COUNT_W-1:0];
        default:          ;
      endcase
    end

    // Status events win over a clear in the same cycle
    if (write_now && write_refused) begin
      status_nxt[STATUS_WRITE_REFUSED] = 1'b1;
    end
    if (decode && header_nxt.ptype == PKT_READ && for_all) begin
      status_nxt[STATUS_READ_REFUSED] = 1'b1;
    end
    if (decode && header_nxt.ptype == PKT_CAPTURE && (for_node || for_all) && enable_r &&
        ({1'b0, header_nxt.count} < strobe_need)) begin
      status_nxt[STATUS_CAPTURE_SHORT] = 1'b1;
    end
    if (decode && scan_frames && !slot_inside) begin
      status_nxt[STATUS_SLOT_OUTSIDE] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot lanes
  // ---------------------------------------------------------------------------
  // The masks follow SLOT one cycle late. A SLOT write ends with its packet
  // at the latest, and the first payload word of the next packet comes two
  // cycles after that at the earliest, so the masks are in place.
  logic [BUS_WIDTH-1:0] lane_data;
  logic [BUS_WIDTH-1:0] chain_tails;
  logic [BUS_WIDTH-1:0] returned;
  logic [   LANE_W-1:0] lane;

  assign lane = slot_r.lane[LANE_W-1:0];

  always_comb begin
    for (int c = 0; c < MAX_CHAINS; c++) begin
      chain_mask_nxt[c] = (c < 32'(slot_r.chains));
    end
    for (int j = 0; j < BUS_WIDTH; j++) begin
      lane_mask_nxt[j] = (j >= 32'(slot_r.lane)) && (j < 32'(slot_r.lane) + 32'(slot_r.chains));
    end
  end

  // Chains at and above BUS_WIDTH never fit a slot
  always_comb begin
    chain_tails = '0;
    for (int c = 0; c < MAX_CHAINS && c < BUS_WIDTH; c++) begin
      chain_tails[c] = i_scan_out[c];
    end
  end

  assign lane_data = i_sn_data >> lane;
  assign returned  = chain_tails << lane;

  // The node tracks whether the next valid word is its slot word, so the
  // shift is only gated by the input valid
  always_comb begin
    slot_next_nxt = slot_next_r;
    if (decode) begin
      slot_next_nxt = scan_active_nxt && (slot_r.word == '0);
    end else if (word.payload && scan_active_r) begin
      if (word.last) begin
        slot_next_nxt = 1'b0;
      end else if (word.frame_word == frame_words_r - 1'b1) begin
        slot_next_nxt = (slot_r.word == '0);
      end else begin
        slot_next_nxt = (word.frame_word + 1'b1 == slot_r.word);
      end
    end
  end

  assign o_shift = slot_next_r && i_sn_valid && i_rst_n && !error;

  always_comb begin
    o_scan_in = '0;
    for (int c = 0; c < MAX_CHAINS && c < BUS_WIDTH; c++) begin
      o_scan_in[c] = o_shift && chain_mask_r[c] && lane_data[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Bus output
  // ---------------------------------------------------------------------------
  logic [BUS_WIDTH-1:0] hold_part;

  if (HW > 1) begin : gen_hold_parts
    logic [HW-1:0][BUS_WIDTH-1:0] hold_parts;
    assign hold_parts = hold_r;
    assign hold_part  = hold_parts[word.sub_index[$clog2(HW)-1:0]];
  end else begin : gen_hold_whole
    assign hold_part = hold_r;
  end

  always_comb begin
    sn_data_nxt = i_sn_data;
    if (o_shift) begin
      sn_data_nxt = (i_sn_data & ~lane_mask_r) | (returned & lane_mask_r);
    end else if (data_word && read_active_r) begin
      if (word.sub_first) begin
        sn_data_nxt = read_value[BUS_WIDTH-1:0];
      end else begin
        sn_data_nxt = hold_part;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture window and strobes
  // ---------------------------------------------------------------------------
  always_comb begin
    window_nxt = window_r;
    if (word.payload && capture_active_r) begin
      if (word.last) begin
        window_nxt = 1'b0;
      end else if (word.first) begin
        window_nxt = 1'b1;
      end
    end
    scan_enable_nxt = enable_nxt && !window_nxt && !error && !error_set;
    capture_nxt = word.payload && capture_active_r && strobe_due_r && (word.index == capture_at_r);
    update_nxt = word.payload && update_active_r && word.first;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_words_r    <= frame_t'(1);
      enable_r         <= 1'b0;
      slot_r           <= SLOT_RESET;
      capture_at_r     <= '0;
      status_r         <= '0;
      write_active_r   <= 1'b0;
      read_active_r    <= 1'b0;
      scan_active_r    <= 1'b0;
      slot_next_r      <= 1'b0;
      capture_active_r <= 1'b0;
      strobe_due_r     <= 1'b0;
      update_active_r  <= 1'b0;
      reg_addr_r       <= '0;
      increment_r      <= 1'b0;
      hold_r           <= '0;
      chain_mask_r     <= MAX_CHAINS'(1);
      lane_mask_r      <= BUS_WIDTH'(1);
      window_r         <= 1'b0;
      scan_enable_r    <= 1'b0;
      capture_r        <= 1'b0;
      update_r         <= 1'b0;
      sn_valid_r       <= 1'b0;
      sn_data_r        <= '0;
      sn_error_r       <= 1'b0;
    end else begin
      frame_words_r    <= frame_words_nxt;
      enable_r         <= enable_nxt;
      slot_r           <= slot_nxt;
      capture_at_r     <= capture_at_nxt;
      status_r         <= status_nxt;
      write_active_r   <= write_active_nxt;
      read_active_r    <= read_active_nxt;
      scan_active_r    <= scan_active_nxt;
      slot_next_r      <= slot_next_nxt;
      capture_active_r <= capture_active_nxt;
      strobe_due_r     <= strobe_due_nxt;
      update_active_r  <= update_active_nxt;
      reg_addr_r       <= reg_addr_nxt;
      increment_r      <= increment_nxt;
      hold_r           <= hold_nxt;
      chain_mask_r     <= chain_mask_nxt;
      lane_mask_r      <= lane_mask_nxt;
      window_r         <= window_nxt;
      scan_enable_r    <= scan_enable_nxt;
      capture_r        <= capture_nxt;
      update_r         <= update_nxt;
      sn_valid_r       <= i_sn_valid;
      sn_data_r        <= sn_data_nxt;
      sn_error_r       <= i_sn_error || error || error_set;
    end
  end

  assign o_sn_valid    = sn_valid_r;
  assign o_sn_data     = sn_data_r;
  assign o_sn_error    = sn_error_r;

  // Chain controls are low in every cycle of a reset, the first included
  assign o_scan_enable = scan_enable_r && i_rst_n;
  assign o_capture     = capture_r && i_rst_n;
  assign o_update      = update_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  if (!(BUS_WIDTH inside {8, 16, 32}) || MAX_CHAINS < 1 || MAX_CHAINS > 32 || NODE_ADDRESS < 0 ||
      NODE_ADDRESS > 62) begin : gen_parameter_check
    $error("zmb_sn_scan_node: BUS_WIDTH, MAX_CHAINS or NODE_ADDRESS out of range");
  end

  a_shift_in_scan :
  assert property (@(posedge i_clk) o_shift |->
    i_rst_n && !error && word.payload && header.ptype == PKT_SCAN && enable_r)
  else $error("zmb_sn_scan_node: shift outside the payload of a SCAN");

  a_one_shift_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word.payload && header.ptype == PKT_SCAN && enable_r && slot_inside |->
    o_shift == (word.frame_word == slot_r.word))
  else $error("zmb_sn_scan_node: shift not on the slot word of the frame");

  a_scan_in_idle :
  assert property (@(posedge i_clk) !o_shift |-> o_scan_in == '0)
  else $error("zmb_sn_scan_node: scan-in bit driven without a shift");

  a_controls_low_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_scan_enable && !o_shift && !o_capture && !o_update)
  else $error("zmb_sn_scan_node: chain control high during reset");

  a_controls_low_in_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    error |-> !o_scan_enable && !o_shift && !o_capture && !o_update && o_sn_error)
  else $error("zmb_sn_scan_node: chain control high in the error state");

  a_error_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error |=> error)
  else $error("zmb_sn_scan_node: error state left without a reset");

  a_capture_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_capture |-> !o_scan_enable && window_r)
  else $error("zmb_sn_scan_node: capture strobe outside the capture window");

  a_strobes_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_capture || o_update |=> !o_capture && !o_update)
  else $error("zmb_sn_scan_node: capture or update strobe longer than one cycle");

  a_no_access_and_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_shift && (write_now || read_now)))
  else $error("zmb_sn_scan_node: register access during a shift");

  a_slot_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_r.chains != '0 && 32'(slot_r.chains) <= MAX_CHAINS &&
    32'(slot_r.lane) + 32'(slot_r.chains) <= BUS_WIDTH)
  else $error("zmb_sn_scan_node: SLOT holds a slot that does not fit");

  a_frame_words_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_words_r != '0)
  else $error("zmb_sn_scan_node: FRAME_WORDS is 0");

endmodule
