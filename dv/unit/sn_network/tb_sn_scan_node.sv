// =============================================================================
// tb_sn_scan_node.sv: scan node bench with chain and node models
// =============================================================================

module tb_sn_scan_node #(
    parameter int BUS_WIDTH    = 16,
    parameter int MAX_CHAINS   = 5,
    parameter int NODE_ADDRESS = 7
);
  import zmb_sn_pkg::*;
  import tb_sn_pkg::*;

  localparam int HW = WORD_W / BUS_WIDTH;
  localparam int CYCLE_LIMIT = 3_000_000;
  localparam int OTHER_ADDRESS = (NODE_ADDRESS + 1) % 63;

  // Register addresses and STATUS bits as the specification numbers them
  localparam int ID = 0;
  localparam int STATUS = 1;
  localparam int FRAME_WORDS = 2;
  localparam int ENABLE = 3;
  localparam int SLOT = 4;
  localparam int CAPTURE_AT = 5;
  localparam int WRITE_REFUSED = 1;
  localparam int READ_REFUSED = 2;
  localparam int CAPTURE_SHORT = 4;
  localparam int SLOT_OUTSIDE = 8;

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic                  clk;
  logic                  rst_n;
  logic                  sn_valid;
  logic [ BUS_WIDTH-1:0] sn_data;
  logic                  sn_error_in;
  logic                  out_valid;
  logic [ BUS_WIDTH-1:0] out_data;
  logic                  out_error;
  logic                  scan_enable;
  logic                  shift;
  logic                  capture;
  logic                  update;
  logic [MAX_CHAINS-1:0] scan_in;
  logic [MAX_CHAINS-1:0] scan_out;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  zmb_sn_scan_node #(
      .BUS_WIDTH   (BUS_WIDTH),
      .NODE_ADDRESS(NODE_ADDRESS),
      .MAX_CHAINS  (MAX_CHAINS)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_sn_valid   (sn_valid),
      .i_sn_data    (sn_data),
      .i_sn_error   (sn_error_in),
      .o_sn_valid   (out_valid),
      .o_sn_data    (out_data),
      .o_sn_error   (out_error),
      .o_scan_enable(scan_enable),
      .o_shift      (shift),
      .o_capture    (capture),
      .o_update     (update),
      .o_scan_in    (scan_in),
      .i_scan_out   (scan_out)
  );

  // ---------------------------------------------------------------------------
  // Core model
  // ---------------------------------------------------------------------------
  // Chain c is a queue with its tail at index 0. A shift takes the scan-in
  // bit at the head and shows the new tail after the edge. A capture loads a
  // pattern that depends on the capture number.
  bit chain       [MAX_CHAINS][$];
  int capture_number;

  always_comb begin
    for (int c = 0; c < MAX_CHAINS; c++) scan_out[c] = chain[c][0];
  end

  function automatic void chain_shift(logic [MAX_CHAINS-1:0] bits);
    for (int c = 0; c < MAX_CHAINS; c++) begin
      void'(chain[c].pop_front());
      chain[c].push_back(bits[c]);
    end
  endfunction

  function automatic void chain_capture();
    capture_number++;
    for (int c = 0; c < MAX_CHAINS; c++) begin
      for (int k = 0; k < chain[c].size(); k++) begin
        chain[c][k] = 1'((capture_number * 7 + c * 3 + k * 5) % 11 > 5);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Node model
  // ---------------------------------------------------------------------------
  typedef struct {
    value_t data;
    bit     header;
    int     part;
    int     position;
    value_t value;
  } item_t;

  item_t       stream             [$];

  // Registers
  int          m_frame_words;
  bit          m_enable;
  int          m_slot_word;
  int          m_lane;
  int          m_chains;
  int          m_capture_at;
  int          m_status;
  bit          m_error;
  bit          m_window;

  // FRAME_WORDS that a SCAN being built will meet
  int          m_frame_words_at_send;

  // Packet in progress
  int          m_type;
  int          m_addr_field;
  int          m_count;
  bit          m_taking_part;
  bit          m_strobe_due;
  int          m_reg_addr;
  bit          m_increment;
  value_t      m_read_value;

  function automatic void model_reset();
    m_frame_words = 1;
    m_enable      = 1'b0;
    m_slot_word   = 0;
    m_lane        = 0;
    m_chains      = 1;
    m_capture_at  = 0;
    m_status      = 0;
    m_error       = 1'b0;
    m_window      = 1'b0;
    m_type        = 0;
  endfunction

  function automatic value_t model_read(int addr);
    case (addr)
      ID:          return {8'(BUS_WIDTH), 8'(MAX_CHAINS), 2'b00, 6'(NODE_ADDRESS), 8'd2};
      STATUS:      return value_t'(m_status);
      FRAME_WORDS: return value_t'(m_frame_words);
      ENABLE:      return value_t'(m_enable);
      SLOT:        return {8'd0, 8'(m_chains), 8'(m_lane), 8'(m_slot_word)};
      CAPTURE_AT:  return value_t'(m_capture_at);
      default:     return '0;
    endcase
  endfunction

  function automatic void model_write(int addr, value_t value);
    int chains;
    int lane;
    case (addr)
      STATUS: m_status = m_status & ~int'(value[3:0]);
      FRAME_WORDS: begin
        if (value[7:0] == 0) m_status |= WRITE_REFUSED;
        else m_frame_words = int'(value[7:0]);
      end
      ENABLE: m_enable = value[0];
      SLOT: begin
        chains = int'(value[23:16]);
        lane   = int'(value[15:8]);
        if (chains == 0 || chains > MAX_CHAINS || lane + chains > BUS_WIDTH) begin
          m_status |= WRITE_REFUSED;
        end else begin
          m_chains    = chains;
          m_lane      = lane;
          m_slot_word = int'(value[7:0]);
        end
      end
      CAPTURE_AT: m_capture_at = int'(value[15:0]);
      default: m_status |= WRITE_REFUSED;
    endcase
  endfunction

  // Expected outputs of one word at the input
  typedef struct {
    value_t                data;
    bit                    shift;
    logic [MAX_CHAINS-1:0] scan_in;
    bit                    capture;
    bit                    update;
  } effect_t;

  function automatic effect_t model_word(item_t item);
    effect_t effect;
    bit      for_node;
    int      data_word;
    int      frame_word;

    effect         = '{default: '0};
    effect.data    = item.data;
    if (m_error) return effect;

    // Header decode on its last bus word
    if (item.header) begin
      if (item.part != HW - 1) return effect;
      if (!header_good(item.value) || type_reserved(int'(item.value[3:0]))) begin
        m_error = 1'b1;
        return effect;
      end
      m_type        = int'(item.value[3:0]);
      m_addr_field  = int'(item.value[9:4]);
      m_count       = int'(item.value[25:10]);
      for_node      = (m_addr_field == NODE_ADDRESS) || (m_addr_field == 63);
      m_taking_part = 1'b0;
      m_strobe_due  = 1'b0;
      case (m_type)
        PKT_WRITE: m_taking_part = for_node;
        PKT_READ: begin
          m_taking_part = (m_addr_field == NODE_ADDRESS);
          if (m_addr_field == 63) m_status |= READ_REFUSED;
        end
        PKT_SCAN: begin
          if (m_enable && m_count > 0) begin
            if (m_slot_word < m_frame_words) m_taking_part = 1'b1;
            else m_status |= SLOT_OUTSIDE;
          end
        end
        PKT_CAPTURE: begin
          m_taking_part = for_node && m_enable;
          m_strobe_due  = (m_count >= m_capture_at + 2);
          if (m_taking_part && !m_strobe_due) m_status |= CAPTURE_SHORT;
        end
        PKT_UPDATE: m_taking_part = for_node && m_enable;
        default: ;
      endcase
      return effect;
    end

    if (!m_taking_part) return effect;
    data_word = item.position / HW - 1;
    case (m_type)
      PKT_WRITE: begin
        if (item.part == HW - 1) begin
          if (data_word < 0) begin
            m_reg_addr  = int'(item.value[15:0]);
            m_increment = item.value[16];
          end else begin
            model_write(m_reg_addr, item.value);
            if (m_increment) m_reg_addr = (m_reg_addr + 1) % 65536;
          end
        end
      end
      PKT_READ: begin
        if (data_word < 0) begin
          if (item.part == HW - 1) begin
            m_reg_addr  = int'(item.value[15:0]);
            m_increment = item.value[16];
          end
        end else begin
          if (item.part == 0) m_read_value = model_read(m_reg_addr);
          effect.data = value_part(m_read_value, BUS_WIDTH, item.part);
          if (item.part == HW - 1 && m_increment) m_reg_addr = (m_reg_addr + 1) % 65536;
        end
      end
      PKT_SCAN: begin
        frame_word = item.position % m_frame_words;
        if (frame_word == m_slot_word) begin
          effect.shift = 1'b1;
          for (int c = 0; c < m_chains; c++) begin
            effect.scan_in[c] = item.data[m_lane+c];
            effect.data[m_lane+c] = scan_out[c];
          end
        end
      end
      PKT_CAPTURE: begin
        if (item.position == m_count - 1) m_window = 1'b0;
        else if (item.position == 0) m_window = 1'b1;
        effect.capture = m_strobe_due && (item.position == m_capture_at);
      end
      PKT_UPDATE: effect.update = (item.position == 0);
      default: ;
    endcase
    return effect;
  endfunction

  // ---------------------------------------------------------------------------
  // Packet building
  // ---------------------------------------------------------------------------
  function automatic value_t random_part();
    return value_t'($urandom) & ((BUS_WIDTH == 32) ? 32'hFFFF_FFFF : (32'd1 << BUS_WIDTH) - 1);
  endfunction

  function automatic void push_value(value_t value, bit header, ref int position);
    item_t item;
    for (int part = 0; part < HW; part++) begin
      item.data     = value_part(value, BUS_WIDTH, part);
      item.header   = header;
      item.part     = part;
      item.position = header ? part : position;
      item.value    = value;
      stream.push_back(item);
      if (!header) position++;
    end
  endfunction

  function automatic void push_header(value_t header);
    int position;
    position = 0;
    push_value(header, 1'b1, position);
  endfunction

  function automatic void push_fillers(int count);
    item_t item;
    for (int position = 0; position < count; position++) begin
      item          = '{default: '0};
      item.data     = random_part();
      item.position = position;
      stream.push_back(item);
    end
  endfunction

  function automatic void send_write(int addr_field, int reg_addr, bit increment, value_t values[$]);
    int position;
    position = 0;
    push_header(make_header(PKT_WRITE, addr_field, values.size()));
    push_value({15'(int'($urandom)), increment, 16'(reg_addr)}, 1'b0, position);
    foreach (values[index]) push_value(values[index], 1'b0, position);
  endfunction

  function automatic void send_write_one(int addr_field, int reg_addr, value_t value);
    value_t values[$];
    values.push_back(value);
    send_write(addr_field, reg_addr, 1'b0, values);
  endfunction

  // Placeholders carry random words that the addressed node replaces
  function automatic void send_read(int addr_field, int reg_addr, bit increment, int count);
    int position;
    position = 0;
    push_header(make_header(PKT_READ, addr_field, count));
    push_value({15'(int'($urandom)), increment, 16'(reg_addr)}, 1'b0, position);
    repeat (count) push_value(value_t'($urandom), 1'b0, position);
  endfunction

  // The payload length follows the FRAME_WORDS that the packet will meet
  function automatic void send_scan(int count);
    push_header(make_header(PKT_SCAN, 63, count));
    push_fillers(count * m_frame_words_at_send);
  endfunction

  function automatic void send_capture(int addr_field, int count);
    push_header(make_header(PKT_CAPTURE, addr_field, count));
    push_fillers(count);
  endfunction

  function automatic void send_update(int addr_field, int count);
    push_header(make_header(PKT_UPDATE, addr_field, count));
    push_fillers(count);
  endfunction

  function automatic void send_bad_header();
    value_t header;
    int     flip;
    if ($urandom_range(0, 2) == 0) begin
      header = make_header(int'($urandom_range(6, 15)), NODE_ADDRESS, 2);
    end else begin
      header = make_header(PKT_CAPTURE, NODE_ADDRESS, 2);
      flip = int'($urandom_range(0, 31));
      header[flip] = !header[flip];
    end
    push_header(header);
    push_fillers(int'($urandom_range(5, 30)));
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle driver and checker
  // ---------------------------------------------------------------------------
  int                    errors;
  int                    checks;
  longint                cycle;
  int                    gap_percent;
  int                    reset_per_mille;
  int                    error_in_per_mille;

  // Expected registered outputs of the next cycle
  bit                    exp_valid;
  value_t                exp_data;
  bit                    exp_error;
  bit                    exp_scan_enable;
  bit                    exp_capture;
  bit                    exp_update;

  // Chain activity applied at the next falling edge
  bit                    pending_shift;
  logic [MAX_CHAINS-1:0] pending_scan_in;
  bit                    pending_capture;

  // Coverage of the run
  int                    shifts_seen;
  int                    captures_seen;
  int                    updates_seen;
  int                    resets_seen;
  int                    resets_in_packet;

  task automatic fail(string what);
    errors++;
    $display("ERROR at %0t: %s", $time, what);
  endtask

  task automatic expect_bit(string what, logic seen, logic expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s is %b, expected %b", what, seen, expected));
  endtask

  // One clock cycle from a falling edge to the next
  task automatic step(bit has_item, item_t item, bit in_reset);
    effect_t effect;

    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "TEST FAILED: watchdog");
    end

    if (pending_shift) chain_shift(pending_scan_in);
    if (pending_capture) chain_capture();

    rst_n       = !in_reset;
    sn_valid    = has_item || (in_reset && 1'($urandom));
    sn_data     = has_item ? BUS_WIDTH'(item.data) : BUS_WIDTH'($urandom);
    sn_error_in = (error_in_per_mille != 0) && ($urandom_range(0, 999) < error_in_per_mille);
    #2;

    effect = '{default: '0};
    if (has_item && !in_reset) effect = model_word(item);

    // Combinational outputs
    expect_bit("o_shift", shift, effect.shift);
    checks++;
    if (scan_in !== effect.scan_in) begin
      fail($sformatf("o_scan_in %b, expected %b", scan_in, effect.scan_in));
    end

    // Outputs registered in the previous cycle, chain controls gated in reset
    expect_bit("o_sn_valid", out_valid, exp_valid);
    if (exp_valid) begin
      checks++;
      if (value_t'(out_data) !== exp_data) begin
        fail($sformatf("o_sn_data %h, expected %h", out_data, exp_data));
      end
    end
    expect_bit("o_sn_error", out_error, exp_error);
    expect_bit("o_scan_enable", scan_enable, exp_scan_enable && !in_reset);
    expect_bit("o_capture", capture, exp_capture && !in_reset);
    expect_bit("o_update", update, exp_update && !in_reset);
    if (capture) captures_seen++;
    if (update) updates_seen++;
    if (shift) shifts_seen++;

    // Chain activity takes effect at the coming edge
    pending_shift   = shift;
    pending_scan_in = scan_in;
    pending_capture = capture;

    // Registered outputs of the next cycle
    if (in_reset) begin
      model_reset();
      exp_valid       = 1'b0;
      exp_data        = '0;
      exp_error       = 1'b0;
      exp_scan_enable = 1'b0;
      exp_capture     = 1'b0;
      exp_update      = 1'b0;
    end else begin
      exp_valid       = has_item;
      exp_data        = effect.data;
      exp_error       = sn_error_in || m_error;
      exp_scan_enable = m_enable && !m_window && !m_error;
      exp_capture     = effect.capture;
      exp_update      = effect.update;
    end
    @(negedge clk);
  endtask

  task automatic reset_node(int length);
    item_t item;
    item = '{default: '0};
    resets_seen++;
    if (stream.size() != 0) resets_in_packet++;
    stream.delete();
    repeat (length) step(1'b0, item, 1'b1);
  endtask

  // Send every queued word with random gaps and random resets
  task automatic drain();
    item_t item;
    while (stream.size() != 0) begin
      if (reset_per_mille != 0 && $urandom_range(0, 999) < reset_per_mille) begin
        reset_node(int'($urandom_range(2, 3)));
      end else if ($urandom_range(0, 99) < gap_percent) begin
        item = '{default: '0};
        step(1'b0, item, 1'b0);
      end else begin
        item = stream.pop_front();
        step(1'b1, item, 1'b0);
      end
    end
  endtask

  task automatic idle(int cycles);
    item_t item;
    item = '{default: '0};
    repeat (cycles) step(1'b0, item, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  class node_traffic;
    int unsigned error_percent;

    function int addr_field(int own_percent, int broadcast_percent);
      int unsigned roll;
      roll = $urandom_range(0, 99);
      if (roll < own_percent) return NODE_ADDRESS;
      if (roll < own_percent + broadcast_percent) return 63;
      return OTHER_ADDRESS;
    endfunction

    function value_t slot_value();
      int chains;
      int lane;
      chains = int'($urandom_range(1, (MAX_CHAINS < BUS_WIDTH) ? MAX_CHAINS : BUS_WIDTH));
      lane   = int'($urandom_range(0, BUS_WIDTH - chains));
      if ($urandom_range(0, 9) == 0) chains = int'($urandom_range(0, 40));
      if ($urandom_range(0, 9) == 0) lane = int'($urandom_range(0, 40));
      return {8'($urandom), 8'(chains), 8'(lane), 8'($urandom_range(0, 4))};
    endfunction

    function value_t register_value(int reg_addr);
      case (reg_addr)
        STATUS:      return value_t'($urandom);
        FRAME_WORDS: return ($urandom_range(0, 9) == 0) ? {24'($urandom), 8'd0} :
                            value_t'($urandom_range(1, 5));
        ENABLE:      return ($urandom_range(0, 4) == 0) ? value_t'($urandom) & ~32'd1 : 32'd1;
        SLOT:        return slot_value();
        CAPTURE_AT:  return value_t'($urandom_range(0, 6));
        default:     return value_t'($urandom);
      endcase
    endfunction

    function int register_address();
      int unsigned roll;
      roll = $urandom_range(0, 99);
      if (roll < 90) return int'($urandom_range(0, 6));
      if (roll < 95) return int'($urandom_range(0, 255)) + 256;
      return int'($urandom_range(0, 65535));
    endfunction

    function void draw_packet();
      int unsigned roll;
      int          reg_addr;
      value_t      values     [$];
      int          count;
      bit          increment;

      roll = $urandom_range(0, 99);
      if ($urandom_range(0, 99) < error_percent) begin
        send_bad_header();
      end else if (roll < 22) begin
        reg_addr  = register_address();
        increment = ($urandom_range(0, 3) == 0);
        count     = ($urandom_range(0, 9) == 0) ? 0 : int'($urandom_range(1, 3));
        for (int index = 0; index < count; index++) begin
          values.push_back(register_value(increment ? reg_addr + index : reg_addr));
        end
        // FRAME_WORDS goes to every node, as tester software writes it
        send_write((reg_addr == FRAME_WORDS) ? 63 : addr_field(70, 20), reg_addr, increment, values);
      end else if (roll < 40) begin
        reg_addr  = register_address();
        increment = ($urandom_range(0, 1) == 0);
        count     = int'($urandom_range(0, 6));
        send_read(addr_field(75, 10), reg_addr, increment, count);
      end else if (roll < 70) begin
        m_frame_words_at_send = m_frame_words;
        count = ($urandom_range(0, 9) == 0) ? int'($urandom_range(0, 40)) : int'($urandom_range(0, 6));
        send_scan(count);
      end else if (roll < 88) begin
        count = int'($urandom_range(0, 9));
        send_capture(addr_field(60, 30), count);
      end else begin
        count = int'($urandom_range(0, 3));
        send_update(addr_field(60, 30), count);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Directed sequences
  // ---------------------------------------------------------------------------
  task automatic configure(int frame_words, int slot_word, int lane, int chains, int capture_at);
    value_t values[$];
    send_write_one(63, FRAME_WORDS, value_t'(frame_words));
    values = '{32'd1, {8'd0, 8'(chains), 8'(lane), 8'(slot_word)}, value_t'(capture_at)};
    send_write(NODE_ADDRESS, ENABLE, 1'b1, values);
    drain();
  endtask

  // Reads every register and a few unmapped addresses, expected from the model
  task automatic read_all();
    send_read(NODE_ADDRESS, ID, 1'b1, 8);
    send_read(NODE_ADDRESS, 16'h0100, 1'b0, 1);
    send_read(NODE_ADDRESS, 16'hFFFF, 1'b1, 2);
    drain();
  endtask

  // A load of L frames into chains of L flops returns the earlier content
  task automatic load_and_unload(int lane, int chains, int frame_words, int slot_word);
    int                    length;
    logic [BUS_WIDTH-1:0]  loaded       [$];
    logic [BUS_WIDTH-1:0]  returned     [$];
    item_t                 item;

    length = 0;
    for (int c = 0; c < MAX_CHAINS; c++) begin
      if (chain[c].size() > length) length = chain[c].size();
    end
    for (int c = 0; c < MAX_CHAINS; c++) begin
      while (chain[c].size() < length) chain[c].push_back(1'b0);
    end
    configure(frame_words, slot_word, lane, chains, 0);

    for (int pass = 0; pass < 2; pass++) begin
      m_frame_words_at_send = frame_words;
      send_scan(length);
      for (int index = 0; index < stream.size(); index++) begin
        if (!stream[index].header && stream[index].position % frame_words == slot_word) begin
          loaded.push_back(BUS_WIDTH'(stream[index].data));
        end
      end
      // The word leaves the node at the edge that ends its cycle
      while (stream.size() != 0) begin
        item = stream.pop_front();
        step(1'b1, item, 1'b0);
        if (!item.header && item.position % frame_words == slot_word) begin
          returned.push_back(out_data);
        end
      end
      idle(2);
    end

    // Bits of the first pass come back in the second, tail first
    checks++;
    for (int frame = 0; frame < length; frame++) begin
      for (int c = 0; c < chains; c++) begin
        if (returned[length+frame][lane+c] !== loaded[frame][lane+c]) begin
          fail($sformatf("chain %0d frame %0d returned %b, loaded %b", c, frame,
                         returned[length+frame][lane+c], loaded[frame][lane+c]));
        end
      end
    end
  endtask

  task automatic directed();
    value_t values[$];

    // Reset values, then every register written and read back
    read_all();
    send_write_one(NODE_ADDRESS, ID, 32'h1234_5678);
    read_all();
    send_write_one(NODE_ADDRESS, STATUS, 32'hF);
    send_write_one(63, FRAME_WORDS, 32'h0000_0100);
    send_write_one(63, FRAME_WORDS, 32'h0000_0103);
    send_write_one(NODE_ADDRESS, ENABLE, 32'hFFFF_FFFE);
    send_write_one(NODE_ADDRESS, SLOT, {8'hAA, 8'(MAX_CHAINS + 1), 8'd0, 8'd1});
    send_write_one(NODE_ADDRESS, SLOT, {8'h00, 8'd0, 8'd0, 8'd1});
    send_write_one(NODE_ADDRESS, SLOT, {8'h00, 8'd1, 8'(BUS_WIDTH), 8'd1});
    send_write_one(NODE_ADDRESS, SLOT, {8'h00, 8'd1, 8'(BUS_WIDTH - 1), 8'd2});
    send_write_one(NODE_ADDRESS, CAPTURE_AT, 32'hFFFF_0003);
    send_write_one(NODE_ADDRESS, 6, 32'h1);
    send_write_one(NODE_ADDRESS, 16'h0100, 32'h1);
    read_all();

    // Writes to another node leave this one alone
    send_write_one(OTHER_ADDRESS, CAPTURE_AT, 32'd9);
    send_write_one(NODE_ADDRESS, STATUS, 32'h1);
    read_all();

    // A broadcast READ passes unchanged and is refused
    send_read(63, ID, 1'b1, 3);
    send_read(OTHER_ADDRESS, ID, 1'b1, 2);
    read_all();
    send_write_one(NODE_ADDRESS, 6, 32'h0);
    send_write_one(NODE_ADDRESS, STATUS, 32'h1);
    read_all();
    send_write_one(NODE_ADDRESS, STATUS, 32'h2);

    // WRITE of count 0 and an incrementing write across the map
    values.delete();
    send_write(NODE_ADDRESS, CAPTURE_AT, 1'b1, values);
    values = '{32'd2, 32'd1, {8'd0, 8'd1, 8'd0, 8'd0}, 32'd1, 32'd5};
    send_write(NODE_ADDRESS, FRAME_WORDS, 1'b1, values);
    read_all();

    // Capture window and strobe at several positions, short packets included
    for (int capture_at = 0; capture_at < 4; capture_at++) begin
      send_write_one(NODE_ADDRESS, CAPTURE_AT, value_t'(capture_at));
      for (int count = 0; count < capture_at + 4; count++) begin
        send_capture((count % 2 == 0) ? NODE_ADDRESS : 63, count);
        drain();
      end
      read_all();
      send_write_one(NODE_ADDRESS, STATUS, 32'hF);
    end
    send_capture(OTHER_ADDRESS, 5);

    // Update strobe, count 0 gives none
    send_update(NODE_ADDRESS, 0);
    send_update(NODE_ADDRESS, 1);
    send_update(63, 3);
    send_update(OTHER_ADDRESS, 2);
    drain();

    // Slot word outside the frame
    configure(2, 2, 0, 1, 0);
    m_frame_words_at_send = 2;
    send_scan(0);
    send_scan(3);
    read_all();
    send_write_one(NODE_ADDRESS, STATUS, 32'hF);

    // SCAN right after a CAPTURE shifts in its first frame
    configure(1, 0, 0, 1, 0);
    send_capture(NODE_ADDRESS, 3);
    m_frame_words_at_send = 1;
    send_scan(4);
    drain();

    // Loads and unloads: first lane, last lane, widest slot
    load_and_unload(0, 1, 1, 0);
    load_and_unload(BUS_WIDTH - 1, 1, 3, 2);
    load_and_unload(BUS_WIDTH - ((MAX_CHAINS < BUS_WIDTH) ? MAX_CHAINS : BUS_WIDTH),
                    (MAX_CHAINS < BUS_WIDTH) ? MAX_CHAINS : BUS_WIDTH, 2, 1);

    // A node that is not enabled takes no part
    send_write_one(NODE_ADDRESS, ENABLE, 32'd0);
    m_frame_words_at_send = 2;
    send_scan(3);
    send_capture(NODE_ADDRESS, 4);
    send_update(NODE_ADDRESS, 1);
    drain();

    // Upstream error line
    error_in_per_mille = 500;
    idle(10);
    error_in_per_mille = 0;
    idle(2);
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  node_traffic traffic;
  string       test_name;

  initial begin
    int packets;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed";
    traffic               = new();
    traffic.error_percent = 0;
    gap_percent           = 25;
    reset_per_mille       = 0;
    error_in_per_mille    = 0;
    packets               = 0;
    m_frame_words_at_send = 1;

    for (int c = 0; c < MAX_CHAINS; c++) begin
      repeat ($urandom_range(1, 12)) chain[c].push_back(1'($urandom));
    end

    model_reset();
    exp_valid       = 1'b0;
    exp_error       = 1'b0;
    exp_scan_enable = 1'b0;
    exp_capture     = 1'b0;
    exp_update      = 1'b0;
    rst_n           = 1'b0;
    sn_valid        = 1'b0;
    sn_data         = '0;
    sn_error_in     = 1'b0;
    @(negedge clk);
    reset_node(3);

    case (test_name)
      "directed": directed();
      "back_to_back": begin
        gap_percent = 0;
        directed();
      end
      "random": begin
        packets            = 2000;
        error_in_per_mille = 5;
      end
      "errors": begin
        packets               = 2000;
        traffic.error_percent = 3;
        reset_per_mille       = 2;
      end
      "reset": begin
        packets         = 2000;
        reset_per_mille = 15;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "TEST FAILED: unknown test");
      end
    endcase

    // Random traffic opens with a working slot
    if (packets != 0) configure(2, 1, 0, 1, 1);
    repeat (packets) begin
      traffic.draw_packet();
      drain();
      // After a header fault, only a reset brings the node back
      if (m_error && $urandom_range(0, 3) == 0) begin
        idle(int'($urandom_range(0, 3)));
        reset_node(2);
        configure(2, 1, 0, 1, 1);
      end
    end
    idle(4);

    // The run must have reached its cases
    checks++;
    if (shifts_seen == 0) fail("no shift was seen");
    if (captures_seen == 0) fail("no capture strobe was seen");
    if (updates_seen == 0) fail("no update strobe was seen");
    if (reset_per_mille != 0 && resets_in_packet == 0) fail("no reset inside a packet");
    $display("BUS_WIDTH %0d MAX_CHAINS %0d: %0d cycles, %0d shifts, %0d captures, %0d updates",
             BUS_WIDTH, MAX_CHAINS, cycle, shifts_seen, captures_seen, updates_seen);
    $display("%0d resets, %0d inside a packet", resets_seen, resets_in_packet);

    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches in %0d checks", errors, checks);
      $fatal(1, "TEST FAILED: %0d mismatches", errors);
    end
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
