// =============================================================================
// tb_sn_parser.sv: packet framing bench for one bus width
// =============================================================================

module tb_sn_parser #(
    parameter int BUS_WIDTH = 16
);
  import zmb_sn_pkg::*;
  import tb_sn_pkg::*;

  localparam int HW = WORD_W / BUS_WIDTH;
  localparam int CYCLE_LIMIT = 2_000_000;

  // ---------------------------------------------------------------------------
  // Packet stimulus
  // ---------------------------------------------------------------------------
  // Drawn with $urandom, because the constraint solver of the coverage
  // simulator is slow and fails some weighted draws.
  class parser_packet;
    int unsigned ptype;
    int unsigned addr;
    int unsigned count;
    int unsigned frame_words;
    int unsigned fault;
    int unsigned error_percent;
    int unsigned long_percent;

    // fault: 0 none, 1 one bit flipped, 2 two bits flipped, 3 reserved type
    function void draw();
      int unsigned roll;
      ptype = $urandom_range(1, 5);
      addr  = $urandom_range(0, 63);

      roll = $urandom_range(0, 99);
      if (roll < 15) count = 0;
      else if (roll < 65) count = $urandom_range(1, 4);
      else if (roll < 100 - long_percent) count = $urandom_range(5, 40);
      else count = $urandom_range(41, 300);

      roll = $urandom_range(0, 99);
      if (roll < 40) frame_words = 1;
      else if (roll < 80) frame_words = $urandom_range(2, 4);
      else frame_words = $urandom_range(5, 255);
      if (frame_words > 8 && count > 5) count = $urandom_range(0, 5);

      fault = ($urandom_range(0, 99) < error_percent) ? $urandom_range(1, 3) : 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic                 clk;
  logic                 rst_n;
  logic                 valid;
  logic [BUS_WIDTH-1:0] data;
  frame_t               frame_words;
  sn_word_t             word;
  header_t              header_nxt;
  header_t              header;
  logic                 error_set;
  logic                 error;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  zmb_sn_parser #(
      .BUS_WIDTH(BUS_WIDTH)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (valid),
      .i_data       (data),
      .i_frame_words(frame_words),
      .o_word       (word),
      .o_header_nxt (header_nxt),
      .o_header     (header),
      .o_error_set  (error_set),
      .o_error      (error)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Each bus word of the stream carries what the parser must say about it.
  // The expectation is built from the packet description, word by word.
  typedef struct {
    value_t   data;
    sn_word_t word;
    bit       check_sub;
    bit       check_frame;
    bit       check_index;
    value_t   header;
    bit       bad_header;
    bit       frame_words_set;
    int       frame_words;
  } item_t;

  item_t  stream      [$];
  int     errors;
  int     checks;
  longint cycle;

  // Model state seen by the checker
  bit     model_error;
  bit     in_packet;
  value_t packet_header;

  // Coverage of the run
  int     type_seen   [8];
  int     empty_seen;
  int     frame_one_seen;
  int     frame_many_seen;
  int     fault_seen;
  int     reset_mid_packet;
  int     reset_seen;
  int     header_after_reset;

  task automatic fail(string what);
    errors++;
    $display("ERROR at %0t: %s", $time, what);
  endtask

  function automatic void push_header(value_t value, bit bad, int frames, bit set_frames);
    item_t item;
    for (int part = 0; part < HW; part++) begin
      item                  = '{default: '0};
      item.data             = value_part(value, BUS_WIDTH, part);
      item.word.header_last = (part == HW - 1);
      item.word.sub_first   = (part == 0);
      item.word.sub_last    = (part == HW - 1);
      item.word.sub_index   = MAX_SUB_W'(part);
      item.check_sub        = 1'b1;
      item.header           = value;
      item.bad_header       = bad && (part == HW - 1);
      item.frame_words_set  = set_frames && (part == 0);
      item.frame_words      = frames;
      stream.push_back(item);
    end
  endfunction

  function automatic void push_packet(parser_packet packet);
    value_t value;
    int     ptype;
    int     length;
    int     flip_a;
    int     flip_b;
    item_t  item;

    ptype = int'(packet.ptype);
    if (packet.fault == 3) begin
      ptype = ($urandom_range(0, 10) == 0) ? 0 : int'($urandom_range(6, 15));
    end
    value = make_header(ptype, int'(packet.addr), int'(packet.count));
    if (packet.fault == 1 || packet.fault == 2) begin
      flip_a = int'($urandom_range(0, 31));
      value[flip_a] = !value[flip_a];
      if (packet.fault == 2) begin
        flip_b = (flip_a + int'($urandom_range(1, 31))) % 32;
        value[flip_b] = !value[flip_b];
      end
    end
    push_header(value, packet.fault != 0, int'(packet.frame_words), ptype == PKT_SCAN);
    if (packet.fault != 0) begin
      fault_seen++;
      return;
    end

    type_seen[ptype]++;
    length = payload_words(ptype, int'(packet.count), BUS_WIDTH, int'(packet.frame_words));
    if (length == 0) empty_seen++;
    if (ptype == PKT_SCAN && packet.count != 0) begin
      if (packet.frame_words == 1) frame_one_seen++;
      else frame_many_seen++;
    end

    for (int position = 0; position < length; position++) begin
      item                = '{default: '0};
      item.data           = value_t'($urandom) & ((BUS_WIDTH == 32) ? '1 : (32'd1 << BUS_WIDTH) - 1);
      item.header         = value;
      item.word.payload   = 1'b1;
      item.word.first     = (position == 0);
      item.word.last      = (position == length - 1);
      item.frame_words    = int'(packet.frame_words);
      if (ptype == PKT_WRITE || ptype == PKT_READ) begin
        item.word.addr_word = (position < HW);
        item.word.sub_first = (position % HW == 0);
        item.word.sub_last  = (position % HW == HW - 1);
        item.word.sub_index = MAX_SUB_W'(position % HW);
        item.check_sub      = 1'b1;
        if (position >= HW) begin
          item.word.index = count_t'(position / HW - 1);
          item.check_index = 1'b1;
        end
      end else if (ptype == PKT_SCAN) begin
        item.word.frame_word = frame_t'(position % int'(packet.frame_words));
        item.check_frame     = 1'b1;
      end else begin
        item.word.index  = count_t'(position);
        item.check_index = 1'b1;
      end
      stream.push_back(item);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one cycle, taken before the clock edge
  // ---------------------------------------------------------------------------
  task automatic check_word(bit has_item, item_t item);
    sn_word_t expected;
    sn_word_t seen;

    checks++;
    seen = word;
    if (!has_item || model_error || !rst_n) begin
      if (seen != '0) fail($sformatf("word flags %h where none are due", seen));
      if (error_set) fail("error set on an idle or ignored word");
      return;
    end

    expected = item.word;
    if (!item.check_sub) begin
      seen.sub_index = '0;
      expected.sub_index = '0;
    end
    if (!item.check_frame) begin
      seen.frame_word = '0;
      expected.frame_word = '0;
    end
    if (!item.check_index) begin
      seen.index = '0;
      expected.index = '0;
    end
    if (seen != expected) begin
      fail($sformatf("word %h: flags %p, expected %p", item.data, seen, expected));
    end
    if (item.word.header_last) begin
      checks++;
      if (header_nxt != item.header) begin
        fail($sformatf("decoded header %h, expected %h", header_nxt, item.header));
      end
      if (error_set != item.bad_header) begin
        fail($sformatf("error set %0b on header %h", error_set, item.header));
      end
    end else if (error_set) begin
      fail("error set away from a header");
    end
    if (item.word.payload) begin
      checks++;
      if (header != item.header) fail($sformatf("packet header %h, expected %h", header, item.header));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  parser_packet packet;
  string        test_name;
  int           gap_percent;
  int           reset_per_mille;
  int           packets_left;
  bit           long_packet_done;

  task automatic run_cycle();
    item_t item;
    bit    has_item;
    bit    drive;
    bit    do_reset;

    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "TEST FAILED: watchdog");
    end

    // Reset at a random word position, two to three cycles long
    do_reset = (reset_per_mille != 0) && ($urandom_range(0, 999) < reset_per_mille);
    if (do_reset) begin
      int length;
      length = int'($urandom_range(2, 3));
      reset_seen++;
      if (stream.size() != 0) reset_mid_packet++;
      for (int step = 0; step < length; step++) begin
        rst_n = 1'b0;
        valid = 1'($urandom);
        data  = BUS_WIDTH'($urandom);
        #2;
        item = '{default: '0};
        check_word(1'b0, item);
        @(negedge clk);
      end
      rst_n = 1'b1;
      stream.delete();
      model_error = 1'b0;
      in_packet   = 1'b0;
      checks++;
      if (error !== 1'b0) fail("error state survived a reset");
      if (header !== '0) fail("packet header survived a reset");
    end

    // Next packet, FRAME_WORDS changes only between packets
    drive = ($urandom_range(0, 99) >= gap_percent);
    if (drive && stream.size() == 0) begin
      if (packets_left == 0) return;
      packet.draw();
      if (!long_packet_done && test_name == "long") begin
        packet.ptype = PKT_CAPTURE;
        packet.count = 65535;
        packet.fault = 0;
        long_packet_done = 1'b1;
      end
      packets_left--;
      push_packet(packet);
      if (do_reset) header_after_reset++;
    end

    has_item = drive && stream.size() != 0;
    if (has_item) begin
      item = stream.pop_front();
      if (item.frame_words_set) frame_words = frame_t'(item.frame_words);
      valid = 1'b1;
      data  = BUS_WIDTH'(item.data);
    end else begin
      item  = '{default: '0};
      valid = 1'b0;
      data  = BUS_WIDTH'($urandom);
    end

    #2;
    check_word(has_item, item);
    checks++;
    if (error !== model_error) fail($sformatf("error state %0b, expected %0b", error, model_error));
    if (has_item && item.bad_header && !model_error) begin
      model_error = 1'b1;
      // The stream goes on with words that must all be ignored
      repeat (int'($urandom_range(4, 40))) begin
        item      = '{default: '0};
        item.data = value_t'($urandom);
        stream.push_back(item);
      end
      item = '{default: '0};
    end
    @(negedge clk);
  endtask

  initial begin
    int packets;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    gap_percent     = 30;
    reset_per_mille = 0;
    packets         = 1500;
    packet          = new();
    packet.error_percent = 0;
    packet.long_percent  = 2;
    case (test_name)
      "random": begin
        packet.error_percent = 2;
        reset_per_mille = 2;
      end
      "back_to_back": gap_percent = 0;
      "errors": begin
        packet.error_percent = 20;
        reset_per_mille = 10;
      end
      "reset": reset_per_mille = 40;
      "long": packets = 200;
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "TEST FAILED: unknown test");
      end
    endcase
    packets_left = packets;

    rst_n       = 1'b0;
    valid       = 1'b0;
    data        = '0;
    frame_words = frame_t'(1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (packets_left != 0 || stream.size() != 0) run_cycle();
    repeat (4) run_cycle();

    // The run must have reached its cases
    checks++;
    for (int ptype = 1; ptype <= 5; ptype++) begin
      if (type_seen[ptype] == 0) fail($sformatf("no packet of type %0d was sent", ptype));
    end
    if (empty_seen == 0) fail("no packet without payload was sent");
    if (frame_one_seen == 0 || frame_many_seen == 0) fail("SCAN frame sizes not covered");
    if (packet.error_percent != 0 && fault_seen == 0) fail("no header fault was sent");
    if (reset_per_mille != 0 && reset_mid_packet == 0) fail("no reset inside a packet");
    $display("BUS_WIDTH %0d: %0d cycles, %0d WRITE, %0d READ, %0d SCAN, %0d CAPTURE, %0d UPDATE",
             BUS_WIDTH, cycle, type_seen[PKT_WRITE], type_seen[PKT_READ], type_seen[PKT_SCAN],
             type_seen[PKT_CAPTURE], type_seen[PKT_UPDATE]);
    $display("%0d without payload, %0d header faults, %0d resets, %0d inside a packet", empty_seen,
             fault_seen, reset_seen, reset_mid_packet);

    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches in %0d checks", errors, checks);
      $fatal(1, "TEST FAILED: %0d mismatches", errors);
    end
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
