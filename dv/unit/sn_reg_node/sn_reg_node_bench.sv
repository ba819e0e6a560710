// =============================================================================
// sn_reg_node_bench.sv: register node bench with instrument and cycle model
// =============================================================================

module sn_reg_node_bench #(
    parameter int BUS_WIDTH    = 16,
    parameter int NODE_ADDRESS = 5
);
  import zmb_sn_pkg::*;
  import sn_reg_node_model_pkg::*;

  localparam int HW = 32 / BUS_WIDTH;
  localparam int TEST_CYCLES = 400000;
  localparam int OTHER_ADDRESS = (NODE_ADDRESS + 7) % 63;

  typedef logic [BUS_WIDTH-1:0] bus_t;
  typedef bit [31:0] word_list_t[];

  function automatic word_list_t list_of(int count, bit [31:0] first = 0, bit [31:0] second = 0,
                                         bit [31:0] third = 0);
    word_list_t values;
    values = new[count];
    if (count > 0) values[0] = first;
    if (count > 1) values[1] = second;
    if (count > 2) values[2] = third;
    return values;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic             block_rst_n;
  logic             net_rst_n;
  logic             rst_n;
  logic             sn_valid;
  bus_t             sn_data;
  logic             sn_error_in;
  logic             out_valid;
  bus_t             out_data;
  logic             out_error;
  logic             reg_write;
  logic             reg_read;
  instrument_addr_t reg_addr;
  word_t            reg_wdata;
  word_t            reg_rdata;
  logic             reg_hit;

  assign rst_n = block_rst_n && net_rst_n;

  zmb_sn_reg_node #(
      .BUS_WIDTH   (BUS_WIDTH),
      .NODE_ADDRESS(NODE_ADDRESS)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_sn_valid (sn_valid),
      .i_sn_data  (sn_data),
      .i_sn_error (sn_error_in),
      .o_sn_valid (out_valid),
      .o_sn_data  (out_data),
      .o_sn_error (out_error),
      .o_reg_write(reg_write),
      .o_reg_read (reg_read),
      .o_reg_addr (reg_addr),
      .o_reg_wdata(reg_wdata),
      .i_reg_rdata(reg_rdata),
      .i_reg_hit  (reg_hit)
  );

  // ---------------------------------------------------------------------------
  // Instrument
  // ---------------------------------------------------------------------------
  // Only the block reset clears the instrument, as in the reference top
  word_t      inst_regs   [256];
  longint     cycle_r;
  inst_kind_e kind;
  int         inst_writes;
  int         inst_reads;

  always_comb begin
    kind = inst_kind(int'(reg_addr));
    case (kind)
      INST_WRITABLE: reg_rdata = inst_regs[reg_addr];
      INST_CONSTANT: reg_rdata = inst_constant(int'(reg_addr));
      INST_COUNTER:  reg_rdata = cycle_r[31:0];
      default:       reg_rdata = inst_junk(int'(reg_addr));
    endcase
    reg_hit = reg_write ? kind == INST_WRITABLE : kind != INST_UNMAPPED;
  end

  always @(posedge clk) begin
    cycle_r <= cycle_r + 1;
    if (!block_rst_n) begin
      for (int i = 0; i < 256; i++) inst_regs[i] <= '0;
    end else if (reg_write && reg_hit) begin
      inst_regs[reg_addr] <= reg_wdata;
    end
    if (reg_write) inst_writes++;
    if (reg_read) inst_reads++;
  end

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------
  reg_node_model        model;
  int                   errors;
  int                   checks;
  bit                   checking;
  bit                   exp_valid;
  bit            [31:0] exp_data;
  bit                   exp_error;
  bus_t                 out_words         [$];
  int                   cycles_in_error;
  int                   first_cycle_words;
  bit                   in_reset_before;

  task automatic fail(string what);
    errors++;
    $display("ERROR at %0t: %s", $time, what);
  endtask

  task automatic expect_value(string what, logic [31:0] seen, logic [31:0] expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
  endtask

  // The bus output is compared with what the model predicted one edge
  // earlier, the register port with what it predicts for this cycle
  always @(posedge clk) begin
    if (checking) begin
      expect_value("o_sn_valid", 32'(out_valid), 32'(exp_valid));
      if (exp_valid) expect_value("o_sn_data", 32'(out_data), exp_data);
      expect_value("o_sn_error", 32'(out_error), 32'(exp_error));
      if (out_valid && rst_n) out_words.push_back(out_data);

      if (!rst_n) begin
        expect_value("register strobes in reset", 32'({reg_write, reg_read}), 32'd0);
        model.reset_node();
        if (!block_rst_n) model.reset_instrument();
        exp_valid = 1'b0;
        exp_error = 1'b0;
      end else begin
        if (in_reset_before && sn_valid) first_cycle_words++;
        model.step(sn_valid, 32'(sn_data), cycle_r);
        expect_value("o_reg_write", 32'(reg_write), 32'(model.exp_write));
        expect_value("o_reg_read", 32'(reg_read), 32'(model.exp_read));
        if (model.exp_write || model.exp_read) begin
          expect_value("o_reg_addr", 32'(reg_addr), 32'(model.exp_offset));
        end
        if (model.exp_write) expect_value("o_reg_wdata", reg_wdata, model.exp_wdata);
        exp_valid = sn_valid;
        exp_data  = model.out_data;
        exp_error = sn_error_in || model.error;
        if (model.error) cycles_in_error++;
      end
    end
    in_reset_before = !rst_n;
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  // Inputs change at the falling edge. gap_percent is the chance of an idle
  // cycle before each bus word, with junk on the data lanes.
  int gap_percent;
  bit after_reset;

  task automatic idle(int cycles);
    repeat (cycles) begin
      sn_valid = 1'b0;
      sn_data  = bus_t'($urandom);
      @(negedge clk);
    end
  endtask

  task automatic drive_word(bus_t value);
    while ($urandom_range(99) < gap_percent) idle(1);
    after_reset = 1'b0;
    sn_valid    = 1'b1;
    sn_data  = value;
    @(negedge clk);
  endtask

  // Random valid words are driven during the reset, to be dropped
  task automatic reset_pulse(bit block, bit network, int cycles);
    block_rst_n = !block;
    net_rst_n   = !network;
    repeat (cycles) begin
      sn_valid = 1'($urandom);
      sn_data  = bus_t'($urandom);
      @(negedge clk);
    end
    block_rst_n = 1'b1;
    net_rst_n   = 1'b1;
    sn_error_in = 1'b0;
    after_reset = 1'b1;
  endtask

  task automatic random_reset();
    int which;
    which = $urandom_range(2);
    reset_pulse(which != 1, which != 0, $urandom_range(2, 4));
  endtask

  function automatic void split(bit [31:0] value, ref bus_t words[$]);
    for (int s = 0; s < HW; s++) words.push_back(bus_t'(value >> (s * BUS_WIDTH)));
  endfunction

  // Bus words of a packet. The SCAN length follows the FRAME_WORDS that the
  // model holds when the packet starts.
  function automatic void packet_words(sn_packet packet, ref bus_t words[$]);
    longint payload;
    split(packet.header(), words);
    case (packet.ptype)
      1, 2: begin
        split(packet.address_word(), words);
        foreach (packet.data[i]) split(packet.data[i], words);
      end
      3: payload = longint'(packet.count) * model.frame_words;
      default: payload = packet.count;
    endcase
    if (packet.ptype != 1 && packet.ptype != 2) begin
      for (longint i = 0; i < payload; i++) words.push_back(bus_t'($urandom));
    end
  endfunction

  // A cut_at of 0 or more gives a reset in place of that bus word
  task automatic send(sn_packet packet, int cut_at = -1, bit block = 1'b0, bit network = 1'b1);
    bus_t words[$];
    packet_words(packet, words);
    foreach (words[i]) begin
      if (i == cut_at) begin
        reset_pulse(block, network, $urandom_range(2, 4));
        return;
      end
      drive_word(words[i]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed packets
  // ---------------------------------------------------------------------------
  function automatic sn_packet make_packet(int ptype, int addr, bit [15:0] reg_addr, bit increment,
                                           int count);
    sn_packet packet;
    packet           = new(NODE_ADDRESS, 0, 0);
    packet.ptype     = ptype;
    packet.addr      = addr;
    packet.reg_addr  = reg_addr;
    packet.increment = increment;
    packet.count     = count;
    packet.bad_check = 1'b0;
    packet.data      = new[count];
    return packet;
  endfunction

  task automatic write_words(int addr, bit [15:0] reg_addr, bit increment, bit [31:0] values[]);
    sn_packet packet;
    packet = make_packet(1, addr, reg_addr, increment, values.size());
    foreach (values[i]) packet.data[i] = values[i];
    send(packet);
  endtask

  task automatic write_word(bit [15:0] reg_addr, bit [31:0] value, int addr = NODE_ADDRESS);
    bit [31:0] values[];
    values    = new[1];
    values[0] = value;
    write_words(addr, reg_addr, 1'b0, values);
  endtask

  // Placeholder values as they left the node. The output queue is emptied
  // first and read after the packet has passed.
  task automatic read_words(int addr, bit [15:0] reg_addr, bit increment, int count,
                            output bit [31:0] values[]);
    sn_packet packet;
    packet = make_packet(2, addr, reg_addr, increment, count);
    foreach (packet.data[i]) packet.data[i] = $urandom;
    if (!after_reset) idle(2);
    out_words.delete();
    send(packet);
    idle(2);
    values = new[count];
    expect_value("words out of a READ", out_words.size(), (count + 2) * HW);
    foreach (values[k]) begin
      values[k] = '0;
      for (int s = 0; s < HW; s++) begin
        values[k] |= 32'(out_words[(k+2)*HW+s]) << (s * BUS_WIDTH);
      end
    end
  endtask

  task automatic expect_read(bit [15:0] reg_addr, bit [31:0] expected);
    bit [31:0] values[];
    read_words(NODE_ADDRESS, reg_addr, 1'b0, 1, values);
    expect_value($sformatf("read of 0x%04h", reg_addr), values[0], expected);
  endtask

  task automatic expect_status(bit [3:0] expected);
    expect_read(16'h0001, 32'(expected));
    write_word(16'h0001, 32'hF);
  endtask

  // ---------------------------------------------------------------------------
  // Directed test
  // ---------------------------------------------------------------------------
  task automatic directed_test();
    bit       [31:0] values        [];
    bit       [31:0] written       [];
    bit       [31:0] id_value;
    sn_packet        packet;
    int              writes_before;
    int              reads_before;
    bus_t            words         [$ ];

    id_value = {8'(BUS_WIDTH), 8'd0, 2'b00, 6'(NODE_ADDRESS), 8'd1};

    // Access in the first cycle after reset, and reset values
    expect_read(16'h0000, id_value);
    read_words(NODE_ADDRESS, 16'h0000, 1'b1, 5, values);
    expect_value("ID by increment", values[0], id_value);
    expect_value("STATUS after reset", values[1], 32'd0);
    expect_value("FRAME_WORDS after reset", values[2], 32'd1);
    expect_value("unmapped 0x0003", values[3], 32'd0);
    expect_value("unmapped 0x0004", values[4], 32'd0);

    // Instrument words with increment, read back
    written = new[8];
    foreach (written[i]) written[i] = $urandom;
    write_words(NODE_ADDRESS, 16'h0100, 1'b1, written);
    read_words(NODE_ADDRESS, 16'h0100, 1'b1, 8, values);
    foreach (values[i]) expect_value($sformatf("instrument word %0d", i), values[i], written[i]);
    expect_status(4'b0000);

    // Without increment every word goes to one register
    write_words(NODE_ADDRESS, 16'h0103, 1'b0, list_of(3, 32'h1111_1111, 32'h2222_2222, 32'h3333_3333
                ));
    read_words(NODE_ADDRESS, 16'h0103, 1'b0, 3, values);
    foreach (values[i]) expect_value("repeated read", values[i], 32'h3333_3333);
    expect_read(16'h0104, written[4]);

    // Read-only constants and the cycle counter
    read_words(NODE_ADDRESS, 16'h0108, 1'b1, 5, values);
    for (int i = 0; i < 4; i++) expect_value("constant", values[i], inst_constant(8 + i));
    expect_value("counter running", 32'(values[4] > 0), 32'd1);

    // COUNT 0 gives no strobe
    writes_before = inst_writes;
    reads_before  = inst_reads;
    write_words(NODE_ADDRESS, 16'h0100, 1'b1, list_of(0));
    read_words(NODE_ADDRESS, 16'h0100, 1'b1, 0, values);
    expect_value("strobes of COUNT 0", inst_writes + inst_reads, writes_before + reads_before);
    expect_status(4'b0000);

    // Refused writes: read-only, unmapped, ID, above the window
    write_word(16'h0108, 32'h1234_5678);
    expect_status(4'b0001);
    expect_read(16'h0108, inst_constant(8));
    write_word(16'h0150, 32'h1);
    expect_status(4'b0001);
    write_word(16'h0000, 32'hFFFF_FFFF);
    expect_status(4'b0001);
    expect_read(16'h0000, id_value);
    write_word(16'h0010, 32'h1);
    expect_status(4'b0001);
    write_word(16'h0200, 32'h1);
    expect_status(4'b0001);
    write_word(16'hFFFF, 32'h1);
    expect_status(4'b0001);

    // Unmapped reads return 0 and are not refused
    expect_read(16'h0150, 32'd0);
    expect_read(16'h01F0, 32'd0);
    expect_read(16'h0200, 32'd0);
    expect_read(16'h00FF, 32'd0);
    expect_status(4'b0000);

    // Increment across the end of the window and across 0xFFFF
    write_words(NODE_ADDRESS, 16'h01FF, 1'b1, list_of(2, 32'hAAAA_0001, 32'hAAAA_0002));
    expect_read(16'h01FF, 32'hAAAA_0001);
    expect_status(4'b0001);
    read_words(NODE_ADDRESS, 16'hFFFF, 1'b1, 3, values);
    expect_value("read across 0xFFFF", values[1], id_value);
    expect_value("STATUS read across 0xFFFF", values[2], 32'd0);

    // STATUS clears only the bits written with 1
    write_word(16'h0000, 32'h0);
    read_words(63, 16'h0000, 1'b0, 1, values);
    expect_read(16'h0001, 32'b11);
    write_word(16'h0001, 32'b10);
    expect_read(16'h0001, 32'b01);
    write_word(16'h0001, 32'hFFFF_FFF0);
    expect_read(16'h0001, 32'b01);
    expect_status(4'b0001);

    // FRAME_WORDS by broadcast, refusals of 0, and a SCAN framed by it
    write_word(16'h0002, 32'h0000_0003, 63);
    expect_read(16'h0002, 32'd3);
    write_word(16'h0002, 32'h0000_0000);
    write_word(16'h0002, 32'h0000_0100);
    expect_read(16'h0002, 32'd3);
    expect_status(4'b0001);
    write_word(16'h0002, 32'hFFFF_FF05);
    expect_read(16'h0002, 32'd5);
    packet = make_packet(3, 63, 16'h0, 1'b0, 2);
    send(packet);
    expect_read(16'h0002, 32'd5);
    write_word(16'h0002, 32'd1, 63);

    // Broadcast WRITE acts, broadcast READ passes unchanged
    write_word(16'h0105, 32'hB0AD_CA57, 63);
    expect_read(16'h0105, 32'hB0AD_CA57);
    reads_before = inst_reads;
    packet       = make_packet(2, 63, 16'h0105, 1'b1, 3);
    foreach (packet.data[i]) packet.data[i] = $urandom;
    words.delete();
    packet_words(packet, words);
    idle(2);
    out_words.delete();
    send(packet);
    idle(2);
    expect_value("broadcast READ length", out_words.size(), words.size());
    foreach (words[i]) expect_value("broadcast READ word", 32'(out_words[i]), 32'(words[i]));
    expect_value("reads of a broadcast READ", inst_reads, reads_before);
    expect_status(4'b0010);

    // Packets for another node pass and change nothing
    writes_before = inst_writes;
    write_word(16'h0105, 32'h0, OTHER_ADDRESS);
    write_word(16'h0002, 32'h7, OTHER_ADDRESS);
    read_words(OTHER_ADDRESS, 16'h0000, 1'b0, 1, values);
    expect_value("instrument writes for another node", inst_writes, writes_before);
    expect_read(16'h0105, 32'hB0AD_CA57);
    expect_read(16'h0002, 32'd1);
    expect_status(4'b0000);

    // CAPTURE and UPDATE are framed by their count
    packet = make_packet(4, 63, 16'h0, 1'b0, 3);
    send(packet);
    packet = make_packet(5, NODE_ADDRESS, 16'h0, 1'b0, 0);
    send(packet);
    packet = make_packet(5, NODE_ADDRESS, 16'h0, 1'b0, 2);
    send(packet);
    expect_read(16'h0105, 32'hB0AD_CA57);

    // Back to back with no idle word, then with random gaps
    gap_percent = 0;
    write_word(16'h0106, 32'h0606_0606);
    expect_read(16'h0106, 32'h0606_0606);
    write_words(NODE_ADDRESS, 16'h0100, 1'b1, list_of(2, 32'h1, 32'h2));
    read_words(NODE_ADDRESS, 16'h0100, 1'b1, 2, values);
    expect_value("back to back word 0", values[0], 32'h1);
    expect_value("back to back word 1", values[1], 32'h2);
    gap_percent = 40;
    write_words(NODE_ADDRESS, 16'h0100, 1'b1, list_of(3, 32'h3, 32'h4, 32'h5));
    read_words(NODE_ADDRESS, 16'h0100, 1'b1, 3, values);
    foreach (values[i]) expect_value("gapped word", values[i], 32'(3 + i));
    gap_percent = 0;

    // A write cut before its last bus word changes nothing
    for (int cut = 0; cut < HW; cut++) begin
      packet = make_packet(1, NODE_ADDRESS, 16'h0107, 1'b0, 1);
      packet.data[0] = 32'hC0C0_0000 + 32'(cut);
      writes_before = inst_writes;
      send(packet, 2 * HW + cut, 1'b0, 1'b1);
      expect_value("instrument write cut by reset", inst_writes, writes_before);
      expect_read(16'h0107, written[7]);
    end
    write_word(16'h0002, 32'd4);
    packet         = make_packet(1, 63, 16'h0002, 1'b0, 1);
    packet.data[0] = 32'd9;
    send(packet, 3 * HW - 1, 1'b1, 1'b0);
    expect_read(16'h0002, 32'd1);

    // The network reset keeps the instrument, the block reset clears it
    write_word(16'h0106, 32'h0BAD_F00D);
    write_word(16'h0002, 32'd2);
    reset_pulse(1'b0, 1'b1, 2);
    expect_read(16'h0106, 32'h0BAD_F00D);
    expect_read(16'h0002, 32'd1);
    reset_pulse(1'b1, 1'b0, 3);
    expect_read(16'h0106, 32'h0);
    reset_pulse(1'b0, 1'b1, 2);
    write_word(16'h0101, 32'h0F1F_2F3F);
    expect_read(16'h0101, 32'h0F1F_2F3F);

    // The error line of the node before is ORed in, the node still works
    sn_error_in = 1'b1;
    write_word(16'h0106, 32'h6);
    expect_read(16'h0106, 32'h6);
    reset_pulse(1'b0, 1'b1, 2);

    // Header errors: flipped check bits, flipped field bits, reserved types
    for (int trial = 0; trial < 8; trial++) begin
      packet = make_packet(1, NODE_ADDRESS, 16'h0106, 1'b0, 1);
      packet.data[0] = 32'hEEEE_0000 + 32'(trial);
      case (trial)
        0: begin
          packet.bad_check = 1'b1;
          packet.flip_a    = 26;
          packet.flip_b    = -1;
        end
        1: begin
          packet.bad_check = 1'b1;
          packet.flip_a    = 31;
          packet.flip_b    = 0;
        end
        2: begin
          packet.bad_check = 1'b1;
          packet.flip_a    = 4;
          packet.flip_b    = -1;
        end
        3: begin
          packet.bad_check = 1'b1;
          packet.flip_a    = 10;
          packet.flip_b    = 25;
        end
        4: packet.ptype = 0;
        5: packet.ptype = 6;
        6: packet.ptype = 15;
        default: begin
          packet.bad_check = 1'b1;
          packet.flip_a    = 15;
          packet.flip_b    = 16;
        end
      endcase
      writes_before = inst_writes;
      send(packet);
      write_word(16'h0106, 32'hEEEE_FFFF);
      read_words(NODE_ADDRESS, 16'h0106, 1'b0, 1, values);
      expect_value("instrument writes in the error state", inst_writes, writes_before);
      expect_value("error line", 32'(out_error), 32'd1);
      reset_pulse(trial % 2 == 1, 1'b1, 2);
      expect_read(16'h0106, (trial % 2 == 1) ? 32'h0 : 32'h6);
      if (trial % 2 == 1) write_word(16'h0106, 32'h6);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random test
  // ---------------------------------------------------------------------------
  task automatic random_test(int packets, int error_percent, int reset_percent);
    sn_packet packet;
    int       cut_at;
    int       reset_kind;
    bus_t     words      [$];
    packet = new(NODE_ADDRESS, 6, error_percent);
    for (int n = 0; n < packets; n++) begin
      if (!packet.randomize()) fail("packet randomize");
      gap_percent = (n % 200 < 100) ? 0 : int'($urandom_range(50));
      cut_at      = -1;
      if (int'($urandom_range(99)) < reset_percent) begin
        words.delete();
        packet_words(packet, words);
        cut_at = $urandom_range(words.size());
      end
      reset_kind = $urandom_range(2);
      send(packet, cut_at, reset_kind != 1, reset_kind != 0);
      if (model.error && int'($urandom_range(99)) < 30) random_reset();
      if ($urandom_range(99) < 3) idle($urandom_range(1, 3));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin : watchdog
    repeat (TEST_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "TEST FAILED: watchdog");
  end

  initial begin : stimulus
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed";

    model             = new(BUS_WIDTH, NODE_ADDRESS);
    errors            = 0;
    checks            = 0;
    checking          = 1'b0;
    exp_valid         = 1'b0;
    exp_data          = '0;
    exp_error         = 1'b0;
    cycles_in_error   = 0;
    first_cycle_words = 0;
    in_reset_before   = 1'b0;
    gap_percent       = 0;
    after_reset       = 1'b0;
    cycle_r           = 0;
    inst_writes       = 0;
    inst_reads        = 0;
    block_rst_n       = 1'b0;
    net_rst_n         = 1'b0;
    sn_valid          = 1'b0;
    sn_data           = '0;
    sn_error_in       = 1'b0;
    repeat (2) @(posedge clk);
    checking = 1'b1;
    @(negedge clk);
    reset_pulse(1'b1, 1'b1, 2);

    case (test_name)
      "directed": directed_test();
      "random":   random_test(1500, 0, 0);
      "reset":    random_test(1500, 4, 12);
      default:    fail($sformatf("unknown test %s", test_name));
    endcase
    idle(4);

    $display(
        "packets %0d (%0d right after a reset), instrument writes %0d, reads %0d, refused writes %0d, failed headers %0d",
        model.packets, first_cycle_words, inst_writes, inst_reads, model.writes_refused,
        model.headers_failed);
    if (test_name != "directed" && (model.writes_done == 0 || model.reads_done == 0)) begin
      fail("random traffic made no register access");
    end
    if (test_name != "random" && first_cycle_words == 0) begin
      fail("no packet started in the first cycle after a reset");
    end
    if (test_name == "reset" && (model.headers_failed == 0 || cycles_in_error == 0)) begin
      fail("random traffic reached no error state");
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
