// =============================================================================
// tb_sn_tests.svh: scan network tests of the scan and repair harness
// =============================================================================

  localparam int REPAIR_NODE = 1;
  localparam int FIRST_CORE = 2;

  longint begin_ignored;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic word_t slot_value(int word, int lane, int chains);
    return {8'd0, 8'(chains), 8'(lane), 8'(word)};
  endfunction

  // ENABLE, SLOT and CAPTURE_AT are consecutive, so one WRITE sets all three
  task automatic configure_node(int node, bit enable, int word, int lane, int chains,
                                int capture_at = 0);
    value_q values;
    values.push_back(word_t'(enable));
    values.push_back(slot_value(word, lane, chains));
    values.push_back(word_t'(capture_at));
    bus.write(node_addr_t'(node), NODE_ENABLE, values, 1'b1);
  endtask

  task automatic configure_core(int core, bit enable, int word, int lane, int chains,
                                int capture_at = 0);
    configure_node(core + FIRST_CORE, enable, word, lane, chains, capture_at);
  endtask

  // Random slot inside the frame; one core in four takes the last lanes
  task automatic configure_random(int frame, bit last_lane = 1'b0);
    for (int i = 0; i < N_CORES; i++) begin
      int chains;
      int lane;
      chains = $urandom_range(MAX_CHAINS, 1);
      lane = (last_lane || $urandom_range(3) == 0) ? BUS_WIDTH - chains :
          $urandom_range(BUS_WIDTH - chains);
      configure_core(i, 1'b1, $urandom_range(frame - 1), lane, chains, $urandom_range(3));
    end
  endtask

  task automatic read_all_registers();
    longint first;
    for (int node = 0; node < N_CORES + FIRST_CORE; node++) begin
      bus.read_start(node_addr_t'(node), NODE_ID, 7, 1'b1, first);
    end
    bus.drain();
  endtask

  task automatic expect_register(int node, reg_addr_t addr, word_t expected, word_t mask = '1);
    word_t value;
    bus.read_reg(node_addr_t'(node), addr, value);
    expect_equal($sformatf("node %0d register 0x%0h", node, addr), value & mask, expected & mask);
  endtask

  function automatic word_t expected_id(int node);
    word_t value;
    value        = '0;
    value[7:0]   = (node == 0) ? 8'd1 : 8'd2;
    value[13:8]  = 6'(node);
    value[23:16] = (node == 0) ? 8'd0 : (node == REPAIR_NODE) ? 8'd1 : 8'(MAX_CHAINS);
    value[31:24] = 8'(BUS_WIDTH);
    return value;
  endfunction

  function automatic int random_node();
    int pick;
    pick = $urandom_range(N_CORES + FIRST_CORE);
    return (pick == N_CORES + FIRST_CORE) ? int'(BROADCAST) : pick;
  endfunction

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  // FRAME_WORDS is only written by broadcast and the controller only gets
  // writes to its settings and unmapped offsets, so no command starts and
  // framing stays common. MAX_PULSES is never written 0.
  task automatic random_packet(int max_frame = 3);
    int     kind;
    int     node;
    int     count;
    value_q values;
    longint first;
    kind = $urandom_range(99);
    node = random_node();
    if (kind < 10) begin
      int frame;
      frame = $urandom_range(max_frame, 1);
      bus.set_frame_words(frame);
    end else if (kind < 30) begin
      reg_addr_t addr;
      int        pick;
      count = $urandom_range(3);
      pick  = $urandom_range(11);
      case (pick)
        0:       addr = NODE_ID;
        1:       addr = NODE_STATUS;
        2, 3:    addr = NODE_ENABLE;
        4, 5:    addr = NODE_SLOT;
        6:       addr = NODE_CAPTURE_AT;
        7:       addr = 16'h0006;
        8:       addr = INSTRUMENT_BASE + 16'(REG_PULSE_WIDTH);
        9:       addr = INSTRUMENT_BASE + 16'(REG_PROG_TIMING);
        10:      addr = INSTRUMENT_BASE + 16'(REG_MAX_PULSES);
        default: addr = 16'($urandom_range(16'h0210));
      endcase
      if (addr >= INSTRUMENT_BASE && addr < INSTRUMENT_BASE + 16'(REG_PULSE_WIDTH)) begin
        addr = NODE_CAPTURE_AT;
      end
      for (int i = 0; i < count; i++) begin
        word_t value;
        value = $urandom();
        if (addr == NODE_SLOT && $urandom_range(3) != 0) begin
          int chains;
          chains = $urandom_range(MAX_CHAINS, 1);
          value = slot_value($urandom_range(max_frame), $urandom_range(BUS_WIDTH - chains), chains);
        end
        if (addr == NODE_ENABLE && $urandom_range(3) != 0) value = 32'd1;
        if (addr == NODE_CAPTURE_AT) value = $urandom_range(4);
        if (addr == INSTRUMENT_BASE + 16'(REG_MAX_PULSES)) value = $urandom_range(15, 1);
        values.push_back(value);
      end
      bus.write(node_addr_t'(node), addr, values, 1'b0);
    end else if (kind < 50) begin
      reg_addr_t addr;
      case ($urandom_range(
          5
      ))
        0:       addr = 16'($urandom_range(16'h0210));
        1:       addr = INSTRUMENT_BASE + 16'($urandom_range(15));
        default: addr = 16'($urandom_range(6));
      endcase
      bus.read_start(node_addr_t'(node), addr, $urandom_range(4), 1'($urandom()), first);
    end else if (kind < 75) begin
      bus.scan($urandom_range(6));
    end else if (kind < 88) begin
      bus.capture(node_addr_t'(node), $urandom_range(7));
    end else begin
      bus.update(node_addr_t'(node), $urandom_range(3));
    end
  endtask

  task automatic random_traffic(int packets, int max_frame = 3);
    for (int p = 0; p < packets; p++) random_packet(max_frame);
    bus.drain();
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================
  task automatic test_write();
    value_q values;

    for (int node = 0; node < N_CORES + FIRST_CORE; node++) begin
      expect_register(node, NODE_ID, expected_id(node));
    end

    // Mapped registers, one node at a time
    for (int node = FIRST_CORE; node < N_CORES + FIRST_CORE; node++) begin
      configure_node(node, 1'b1, node % 3, BUS_WIDTH - 1, 1, node);
      expect_register(node, NODE_SLOT, slot_value(node % 3, BUS_WIDTH - 1, 1));
      expect_register(node, NODE_CAPTURE_AT, word_t'(node));
      expect_register(node, NODE_ENABLE, 32'd1);
    end
    bus.write_reg(REPAIR_NODE, NODE_SLOT, slot_value(0, BUS_WIDTH - 1, 1));

    // Refused writes, each sets WRITE_REFUSED
    bus.write_reg(FIRST_CORE, NODE_ID, 32'hFFFF_FFFF);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h1);
    bus.write_reg(FIRST_CORE, NODE_STATUS, 32'h1);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h0);
    bus.write_reg(FIRST_CORE, NODE_FRAME_WORDS, 32'h0000_0100);
    bus.write_reg(FIRST_CORE, NODE_SLOT, slot_value(0, 0, 0));
    bus.write_reg(FIRST_CORE, NODE_SLOT, slot_value(0, 0, MAX_CHAINS + 1));
    bus.write_reg(FIRST_CORE, NODE_SLOT, slot_value(0, BUS_WIDTH - MAX_CHAINS + 1, MAX_CHAINS));
    bus.write_reg(REPAIR_NODE, NODE_SLOT, slot_value(0, 0, 2));
    bus.write_reg(FIRST_CORE, NODE_SLOT, slot_value(0, 255, 1));
    bus.write_reg(FIRST_CORE, NODE_SLOT, slot_value(0, 256 - MAX_CHAINS, MAX_CHAINS));
    bus.write_reg(FIRST_CORE, NODE_SLOT, slot_value(0, BUS_WIDTH, 1));
    bus.write_reg(FIRST_CORE, 16'h0006, 32'h1);
    bus.write_reg(FIRST_CORE, 16'h00FF, 32'h1);
    bus.write_reg(FIRST_CORE, 16'h0100, 32'h1);
    bus.write_reg(0, NODE_ENABLE, 32'h1);
    bus.write_reg(0, NODE_SLOT, slot_value(0, 0, 1));
    bus.write_reg(0, 16'h0200, 32'h1);
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_STATUS), 32'h1);
    bus.write_reg(0, INSTRUMENT_BASE + 16'h00FF, 32'h1);
    expect_register(FIRST_CORE, NODE_FRAME_WORDS, 32'd1);
    expect_register(FIRST_CORE, NODE_SLOT, slot_value(FIRST_CORE % 3, BUS_WIDTH - 1, 1));

    // Slot word is not checked, the largest slot fits
    bus.write_reg(FIRST_CORE, NODE_SLOT, slot_value(255, BUS_WIDTH - MAX_CHAINS, MAX_CHAINS));
    expect_register(FIRST_CORE, NODE_SLOT, slot_value(255, BUS_WIDTH - MAX_CHAINS, MAX_CHAINS));
    bus.write_reg(FIRST_CORE, NODE_ENABLE, 32'hFFFF_FFFE);
    expect_register(FIRST_CORE, NODE_ENABLE, 32'h0);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h1);
    expect_register(0, NODE_STATUS, 32'h1);
    expect_register(REPAIR_NODE, NODE_STATUS, 32'h1);

    // Accepted instrument write
    bus.write_reg(0, NODE_STATUS, 32'hF);
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_PULSE_WIDTH), 32'd200);
    expect_register(0, NODE_STATUS, 32'h0);

    // Broadcast WRITE, bits above a field ignored
    bus.write_reg(BROADCAST, NODE_FRAME_WORDS, 32'hFFFF_FF03);
    for (int node = 0; node < N_CORES + FIRST_CORE; node++) begin
      expect_register(node, NODE_FRAME_WORDS, 32'd3);
    end
    bus.write_reg(BROADCAST, NODE_CAPTURE_AT, 32'hABCD_1234);
    expect_register(FIRST_CORE, NODE_CAPTURE_AT, 32'h0000_1234);

    // Several data words at one address, the last one stays
    values = {32'd2, 32'd5, 32'd4};
    bus.write(BROADCAST, NODE_FRAME_WORDS, values, 1'b0);
    expect_register(N_CORES + FIRST_CORE - 1, NODE_FRAME_WORDS, 32'd4);

    // The address wraps from 0xFFFF to 0x0000
    bus.write_reg(BROADCAST, NODE_STATUS, 32'hF);
    values = {32'h1, 32'h1, 32'hF};
    bus.write(FIRST_CORE, 16'hFFFF, values, 1'b1);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h0);

    // Count 0 writes nothing
    values.delete();
    bus.write(BROADCAST, NODE_FRAME_WORDS, values, 1'b1);
    bus.set_frame_words(1);
    read_all_registers();
    random_traffic(60);
    read_all_registers();
  endtask

  task automatic test_read();
    value_q values;
    longint first;

    // Increment and fixed address, every count up to 5
    for (int count = 0; count <= 5; count++) begin
      for (int node = 0; node < N_CORES + FIRST_CORE; node++) begin
        bus.read_start(node_addr_t'(node), 16'(count), count, 1'b1, first);
        bus.read_start(node_addr_t'(node), NODE_ID, count, 1'b0, first);
      end
    end
    bus.read(FIRST_CORE, NODE_ID, 3, 1'b0, values);
    foreach (values[i]) begin
      expect_equal("repeated ID read", values[i], expected_id(FIRST_CORE));
    end

    // Unmapped addresses read 0, the instrument range only in the register node
    bus.read(FIRST_CORE, 16'h00FE, 4, 1'b1, values);
    foreach (values[i]) expect_equal("unmapped read", values[i], 32'd0);
    bus.read(0, 16'h01FE, 4, 1'b1, values);
    expect_equal("unmapped instrument read", values[0], 32'd0);
    expect_equal("unmapped read above the instrument", values[2], 32'd0);
    bus.read(0, INSTRUMENT_BASE + 16'(REG_KEY), 1, 1'b1, values);
    expect_equal("KEY read", values[0], 32'd0);
    bus.read(FIRST_CORE, 16'hFFFF, 2, 1'b1, values);
    expect_equal("read across the address wrap", values[1], expected_id(FIRST_CORE));
    bus.read_start(0, INSTRUMENT_BASE, 11, 1'b1, first);
    bus.read_start(0, 16'h00FD, 16, 1'b1, first);

    // A node address without a node passes the packet unchanged
    bus.read_start(6'd40, NODE_ID, 3, 1'b1, first);

    // Broadcast READ passes and sets READ_REFUSED everywhere
    bus.read(BROADCAST, NODE_ID, 2, 1'b1, values);
    for (int node = 0; node < N_CORES + FIRST_CORE; node++) begin
      expect_register(node, NODE_STATUS, 32'h2);
    end
    bus.write_reg(BROADCAST, NODE_STATUS, 32'h2);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h0);

    // The instrument's settings read back right after their write
    values = {32'hDEAD_0123, 32'h0033_0044, 32'd9};
    bus.write(0, INSTRUMENT_BASE + 16'(REG_PULSE_WIDTH), values, 1'b1);
    bus.read(0, INSTRUMENT_BASE + 16'(REG_PULSE_WIDTH), 3, 1'b1, values);
    expect_equal("PULSE_WIDTH read back", values[0], 32'h0000_0123);
    expect_equal("PROG_TIMING read back", values[1], 32'h0033_0044);
    expect_equal("MAX_PULSES read back", values[2], 32'd9);

    // A READ sees a write of the packet before
    bus.write_reg(FIRST_CORE, NODE_CAPTURE_AT, 32'd77);
    bus.read_start(FIRST_CORE, NODE_CAPTURE_AT, 1, 1'b0, first);
    bus.read_collect(first, 1, values);
    expect_equal("read right after a write", values[0], 32'd77);
    random_traffic(60);
  endtask

  // Each status event followed with no gap by a STATUS write that clears it
  task automatic test_status();
    value_q values;
    bus.gap_percent = 0;
    bus.set_frame_words(2);
    for (int i = 0; i < N_CORES; i++) configure_core(i, 1'b1, 0, 0, 1, 3);

    values = {32'h0, 32'h1};
    bus.write(FIRST_CORE, NODE_ID, values, 1'b1);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h0);

    bus.read_start(BROADCAST, NODE_ID, 1, 1'b1, begin_ignored);
    bus.write_reg(BROADCAST, NODE_STATUS, 32'h2);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h0);
    expect_register(0, NODE_STATUS, 32'h0, 32'h2);

    bus.capture(BROADCAST, 1);
    bus.write_reg(FIRST_CORE, NODE_STATUS, 32'h4);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h0);
    if (N_CORES > 1) expect_register(FIRST_CORE + 1, NODE_STATUS, 32'h4);

    configure_core(0, 1'b1, 2, 0, 1, 3);
    bus.scan(1);
    bus.write_reg(FIRST_CORE, NODE_STATUS, 32'h8);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h0);

    // A clear of other bits leaves a bit that is set
    bus.scan(1);
    bus.write_reg(FIRST_CORE, NODE_STATUS, 32'h7);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h8);
    read_all_registers();
  endtask

  // ===========================================================================
  // Scan, capture and update
  // ===========================================================================
  task automatic test_scan();
    int frames_list[$] = '{1, 2, 3, 5};
    foreach (frames_list[f]) begin
      int frame;
      frame = frames_list[f];
      bus.set_frame_words(frame);
      configure_random(frame, f == 0);
      for (int p = 0; p < 6; p++) bus.scan($urandom_range(2 * MAX_LENGTH, 1));
      bus.gap_percent = 30;
      for (int p = 0; p < 4; p++) bus.scan($urandom_range(MAX_LENGTH, 1));
      bus.gap_percent = 0;
      bus.drain();
    end

    // Every slot at the last lanes, frames of one word
    bus.set_frame_words(1);
    configure_random(1, 1'b1);
    bus.scan(MAX_LENGTH + 3);

    // The address of a SCAN header is ignored
    for (int node = 0; node < 3; node++) begin
      bus.header(PKT_SCAN, node_addr_t'(node * 17), 3);
      repeat (3) bus.put($urandom());
    end

    // A slot word outside the frame takes no part and sets SLOT_OUTSIDE
    bus.set_frame_words(2);
    configure_core(0, 1'b1, 2, 0, 1);
    bus.scan(4);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h8, 32'h8);
    bus.write_reg(FIRST_CORE, NODE_STATUS, 32'hF);
    bus.scan(0);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h0, 32'h8);

    // The longest frame, slots at both ends of it
    bus.set_frame_words(255);
    configure_core(0, 1'b1, 254, BUS_WIDTH - 1, 1);
    configure_core(N_CORES - 1, 1'b1, 0, 0, MAX_CHAINS);
    bus.gap_percent = 10;
    bus.scan(3);
    bus.gap_percent = 0;
    bus.set_frame_words(2);

    // A disabled node passes its lanes
    configure_core(0, 1'b0, 0, 0, MAX_CHAINS);
    bus.scan(5);

    // The repair chain node without chain access returns 0
    configure_node(REPAIR_NODE, 1'b1, 1, BUS_WIDTH - 1, 1);
    bus.scan(6);
    configure_node(REPAIR_NODE, 1'b0, 0, 0, 1);
    bus.drain();
  endtask

  task automatic test_capture();
    int at_list[$] = '{0, 1, 3};
    bus.set_frame_words(2);
    foreach (at_list[a]) begin
      int at;
      int counts[$];
      at     = at_list[a];
      counts = '{0, 1, 2, at + 1, at + 2, at + 5};
      for (int i = 0; i < N_CORES; i++) configure_core(i, 1'b1, i % 2, i, 1 + i % MAX_CHAINS, at);
      foreach (counts[k]) begin
        bus.capture(BROADCAST, counts[k]);
        bus.capture(FIRST_CORE + k % N_CORES, counts[k]);
        bus.gap_percent = 40;
        bus.capture(FIRST_CORE, counts[k]);
        bus.gap_percent = 0;
        bus.scan(2);
      end
      read_all_registers();
      bus.write_reg(BROADCAST, NODE_STATUS, 32'hF);
    end

    // A late strobe
    configure_core(0, 1'b1, 0, 0, 1, 200);
    bus.capture(FIRST_CORE, 201);
    bus.capture(FIRST_CORE, 202);
    bus.gap_percent = 20;
    bus.capture(BROADCAST, 230);
    bus.gap_percent = 0;

    // A capture to a disabled node and to the register node does nothing
    configure_core(0, 1'b0, 0, 0, 1, 0);
    bus.capture(FIRST_CORE, 3);
    bus.capture(0, 3);

    // Back to back with SCAN: the first frame shifts
    configure_core(0, 1'b1, 0, 0, MAX_CHAINS, 0);
    bus.set_frame_words(1);
    bus.capture(BROADCAST, 2);
    bus.scan(3);
    bus.capture(FIRST_CORE, 4);
    bus.update(FIRST_CORE, 1);
    bus.scan(1);
    bus.drain();
  endtask

  task automatic test_update();
    bus.set_frame_words(1);
    for (int i = 0; i < N_CORES; i++) configure_core(i, 1'b1, 0, 0, MAX_CHAINS);
    bus.update(BROADCAST, 0);
    bus.update(BROADCAST, 1);
    bus.scan(3);
    bus.update(FIRST_CORE, 3);
    bus.update(FIRST_CORE + N_CORES - 1, 1);
    bus.gap_percent = 50;
    bus.update(BROADCAST, 4);
    bus.scan(2);
    bus.gap_percent = 0;
    configure_core(0, 1'b0, 0, 0, 1);
    bus.update(FIRST_CORE, 2);
    bus.update(0, 2);
    bus.update(REPAIR_NODE, 2);
    bus.scan(2);
    bus.update(BROADCAST, 1);
    bus.drain();
  endtask

  // Every type with count 0, then every type back to back with no gap
  task automatic test_count0();
    value_q values;
    longint first;
    for (int i = 0; i < N_CORES; i++) configure_core(i, 1'b1, 0, 0, 1, 0);
    bus.write(BROADCAST, NODE_CAPTURE_AT, values, 1'b1);
    bus.read_start(FIRST_CORE, NODE_ID, 0, 1'b1, first);
    bus.scan(0);
    bus.capture(BROADCAST, 0);
    bus.update(BROADCAST, 0);
    bus.scan(2);
    read_all_registers();
    expect_register(FIRST_CORE, NODE_STATUS, 32'h4);
  endtask

  task automatic test_back_to_back();
    bus.gap_percent = 0;
    for (int round = 0; round < 3; round++) begin
      value_q values;
      longint first;
      bus.set_frame_words(1 + round);
      configure_random(1 + round);
      values = {32'd1, 32'd2};
      bus.write(BROADCAST, NODE_CAPTURE_AT, values, 1'b0);
      bus.read_start(FIRST_CORE, NODE_ID, 6, 1'b1, first);
      bus.scan(3);
      bus.capture(BROADCAST, 4);
      bus.update(BROADCAST, 1);
      bus.scan(1);
      bus.read_start(FIRST_CORE + N_CORES - 1, NODE_STATUS, 1, 1'b0, first);
      bus.update(BROADCAST, 1);
      bus.capture(BROADCAST, 4);
      bus.write(BROADCAST, NODE_STATUS, values, 1'b1);
      random_traffic(300, 3);
    end
  endtask

  task automatic test_random();
    sn_packet packet;
    bus.gap_percent = 30;
    bus.gap_max     = 4;
    bus.set_frame_words(2);
    configure_random(2);
    random_traffic(2500, 4);

    packet = new(N_CORES + FIRST_CORE);
    for (int p = 0; p < 200; p++) begin
      if (!packet.randomize()) fail("packet randomization");
      packet.send(bus);
    end
    bus.drain();
  endtask

  // Largest counts, and a SCAN payload longer than 65,535 words
  task automatic test_long();
    value_q values;
    bus.read_start(FIRST_CORE, NODE_ID, 16'hFFFF, 1'b0, begin_ignored);
    bus.drain();
    bus.read(FIRST_CORE, NODE_ID, 2, 1'b1, values);
    expect_equal("ID after the longest READ", values[0], expected_id(FIRST_CORE));

    for (int i = 0; i < N_CORES; i++) configure_core(i, 1'b1, 0, 0, 1, 16'hFFFD);
    bus.update(BROADCAST, 16'hFFFF);
    bus.capture(BROADCAST, 16'hFFFF);
    bus.capture(FIRST_CORE, 16'hFFFE);
    expect_register(FIRST_CORE, NODE_STATUS, 32'h4);

    bus.set_frame_words(255);
    for (int i = 0; i < N_CORES; i++) configure_core(i, 1'b1, 254 - i, 0, 1);
    bus.scan(300);
    bus.drain();
    expect_register(FIRST_CORE, NODE_STATUS, 32'h4);
    expect_true("shifts of the long SCAN", model.shifts[0] >= 300);
  endtask

  // ===========================================================================
  // Header errors
  // ===========================================================================
  // After the failing header every word passes unchanged and every chain
  // control stays low until the network reset.
  task automatic error_case(word_t flip, logic [3:0] ptype = PKT_READ, bit block = 1'b0);
    bus.set_frame_words(1);
    for (int i = 0; i < N_CORES; i++) configure_core(i, 1'b1, 0, 0, 1, 0);
    bus.scan(1);
    if (flip != 0) bus.header(PKT_READ, FIRST_CORE, 2, flip);
    else bus.header(ptype, FIRST_CORE, 2);
    bus.read_start(FIRST_CORE, NODE_ID, 2, 1'b1, begin_ignored);
    bus.scan(2);
    bus.capture(BROADCAST, 3);
    bus.update(BROADCAST, 1);
    for (int i = 0; i < 8; i++) bus.put($urandom());
    bus.drain();
    expect_true("o_sn_error after a failing header", sn.error === 1'b1);
    if (block) bus.block_reset(2);
    else bus.network_reset(2);
    expect_true("o_sn_error cleared by the reset", sn.error === 1'b0);
    expect_register(FIRST_CORE, NODE_ID, expected_id(FIRST_CORE));
  endtask

  task automatic test_header_single();
    for (int b = 0; b < 32; b++) error_case(word_t'(1) << b, PKT_READ, b % 4 == 3);
  endtask

  task automatic test_header_double();
    for (int b = 0; b < 32; b++) begin
      int other;
      other = (b + 1 + $urandom_range(30)) % 32;
      error_case((word_t'(1) << b) | (word_t'(1) << other), PKT_READ, b % 4 == 3);
    end
  endtask

  task automatic test_reserved_type();
    logic [3:0] codes[$] = '{0, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
    foreach (codes[i]) error_case('0, codes[i], i % 2 == 1);
  endtask

  // The design package's check must agree with the one written from the text
  task automatic test_header_check();
    for (int i = 0; i < 20000; i++) begin
      logic [HFIELDS_W-1:0] fields;
      fields = HFIELDS_W'({$urandom(), $urandom()});
      expect_equal("package header check", 64'(zmb_sn_pkg::header_check(fields)),
                   64'(tb_header_check(fields)));
    end
    for (int i = 0; i < 2000; i++) begin
      word_t header;
      word_t flipped;
      int    a;
      int    b;
      header  = make_header(4'($urandom()), 6'($urandom()), 16'($urandom()));
      a       = $urandom_range(31);
      b       = $urandom_range(31);
      flipped = header ^ (word_t'(1) << a) ^ (word_t'(1) << b);
      if (a != b) begin
        expect_true("double flip detected", flipped[31:26] != tb_header_check(flipped[HFIELDS_W-1:0]
                    ));
      end
    end
    random_traffic(20);
  endtask

  // ===========================================================================
  // Resets
  // ===========================================================================
  // The packet under test follows another with no gap, so words are in flight
  // when the reset comes. The reset starts in the cycle of word position and
  // the words given while it is low are dropped. A READ header follows in the
  // first cycle after it.
  task automatic packet_words(int kind, output value_q words);
    value_q values;
    words.delete();
    case (kind)
      0: begin
        words.push_back(make_header(PKT_WRITE, BROADCAST, 2));
        words.push_back(make_address(NODE_CAPTURE_AT, 1'b0));
        words.push_back(32'd2);
        words.push_back(32'd3);
      end
      1: begin
        words.push_back(make_header(PKT_READ, FIRST_CORE, 2));
        words.push_back(make_address(NODE_ID, 1'b1));
        words.push_back($urandom());
        words.push_back($urandom());
      end
      2: words.push_back(make_header(PKT_SCAN, BROADCAST, 2));
      3: words.push_back(make_header(PKT_CAPTURE, BROADCAST, 4));
      5: begin
        words.push_back(make_header(PKT_WRITE, 0, 1));
        words.push_back(make_address(INSTRUMENT_BASE + 16'(REG_PULSE_WIDTH), 1'b0));
        words.push_back($urandom());
      end
      6: begin
        words.push_back(make_header(PKT_WRITE, 0, 2));
        words.push_back(make_address(INSTRUMENT_BASE + 16'(REG_PROG_TIMING), 1'b1));
        words.push_back($urandom());
        words.push_back($urandom_range(15, 1));
      end
      default: words.push_back(make_header(PKT_UPDATE, BROADCAST, 2));
    endcase
  endtask

  task automatic reset_case(int kind, int position, bit block);
    value_q        values;
    logic   [31:0] stream        [$];
    int            payload_words;

    packet_words(kind, values);
    foreach (values[i]) begin
      for (int s = 0; s < HW; s++) stream.push_back(values[i] >> (s * BUS_WIDTH));
    end
    payload_words = (kind == 2 || kind == 3) ? 4 : (kind == 4) ? 2 : 0;
    for (int i = 0; i < payload_words; i++) stream.push_back($urandom());
    if (position >= stream.size()) return;

    bus.set_frame_words(2);
    for (int i = 0; i < N_CORES; i++) configure_core(i, 1'b1, i % 2, 0, MAX_CHAINS, 1);
    bus.scan(1);
    bus.aborted = 1'b0;
    foreach (stream[i]) begin
      if (i == position) bus.reset_request = block ? 2 : 1;
      bus.put(stream[i]);
    end

    bus.read_start(FIRST_CORE, NODE_ID, 6, 1'b1, begin_ignored);
    bus.read_start(0, NODE_ID, 3, 1'b1, begin_ignored);
    bus.read_start(0, INSTRUMENT_BASE + 16'(REG_PULSE_WIDTH), 3, 1'b1, begin_ignored);
    bus.scan(2);
    bus.drain();
    expect_true("o_sn_error low after the reset", sn.error === 1'b0);
  endtask

  task automatic test_resets(bit block);
    for (int kind = 0; kind < 7; kind++) begin
      for (int position = 0; position < 12 * HW; position++) reset_case(kind, position, block);
    end

    // A reset in the middle of random traffic with gaps
    bus.gap_percent = 25;
    for (int round = 0; round < 10; round++) begin
      fork
        random_traffic(30);
        begin
          repeat ($urandom_range(200, 20)) @(negedge clk);
          bus.reset_cycles  = $urandom_range(3, 2);
          bus.reset_request = block ? 2 : 1;
        end
      join
      bus.read_start(FIRST_CORE, NODE_FRAME_WORDS, 1, 1'b0, begin_ignored);
      bus.drain();
    end
    bus.gap_percent  = 0;
    bus.reset_cycles = 2;
  endtask

  // ===========================================================================
  // Repair chain access
  // ===========================================================================
  // The command write is followed with no gap by SCAN, UPDATE and CAPTURE,
  // which must all reach the repair chain.
  task automatic test_chain_access();
    value_q image_words;
    value_q values;
    word_t  status;
    bit     image       [];
    longint first;

    wait_repair_valid();
    bus.idle(1);
    check_repair_pins = 1'b1;
    bus.set_frame_words(1);
    configure_node(REPAIR_NODE, 1'b1, 0, BUS_WIDTH - 1, 1);

    image = new[CHAIN_BITS];
    foreach (image[i]) begin
      image[i] = 1'($urandom());
      image_words.push_back(word_t'(image[i]) << (BUS_WIDTH - 1));
    end

    bus.gap_percent = 0;
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_ACCESS));
    bus.scan(CHAIN_BITS, image_words);
    bus.update(REPAIR_NODE, 1);
    bus.capture(REPAIR_NODE, 2);
    bus.scan(CHAIN_BITS);
    bus.drain();
    for (int s = 0; s < N_SRAMS; s++) begin
      logic [SRAM_REPAIR_BITS-1:0] expected;
      for (int b = 0; b < SRAM_REPAIR_BITS; b++) expected[b] = image[s*SRAM_REPAIR_BITS+b];
      expect_equal($sformatf("SRAM %0d repair pins after UPDATE", s), sram_repair[s], expected);
    end
    bus.read_reg(0, INSTRUMENT_BASE + 16'(REG_STATUS), status);
    expect_equal("controller CHAIN_ACCESS while held", status[ST_CHAIN_ACCESS], 1'b1);
    expect_equal("controller DROPPED while held", status[ST_DROPPED], 1'b0);
    expect_true("repair chain shifts in the model", model.repair.shifts == 2 * CHAIN_BITS);

    // After the release strobes are dropped and the pins stay
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_RELEASE));
    bus.scan(4);
    bus.update(REPAIR_NODE, 1);
    bus.drain();
    bus.read_reg(0, INSTRUMENT_BASE + 16'(REG_STATUS), status);
    expect_equal("controller CHAIN_ACCESS after release", status[ST_CHAIN_ACCESS], 1'b0);
    expect_equal("controller DROPPED after dropped strobes", status[ST_DROPPED], 1'b1);
    expect_true("dropped strobes in the model", model.instrument.dropped_strobes == 5);

    // SCAN right after UPDATE: the update takes the chain before the shift
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_ACCESS));
    bus.scan(CHAIN_BITS / 2);
    bus.update(REPAIR_NODE, 1);
    bus.scan(CHAIN_BITS);
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_RELEASE));
    bus.drain();

    // UPDATE and CAPTURE each right after the command write
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_ACCESS));
    bus.capture(REPAIR_NODE, 2);
    bus.scan(CHAIN_BITS);
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_RELEASE));
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_ACCESS));
    bus.update(REPAIR_NODE, 1);
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_RELEASE));
    bus.drain();
    expect_true("repair chain updates in the model", model.repair.updates == 3);
    expect_true("repair chain captures in the model", model.repair.captures == 2);

    // Same sequence with random gaps and a second image
    bus.gap_percent = 30;
    image_words.delete();
    foreach (image[i]) begin
      image[i] = 1'($urandom());
      image_words.push_back(word_t'(image[i]) << (BUS_WIDTH - 1));
    end
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_ACCESS));
    bus.scan(CHAIN_BITS, image_words);
    bus.update(REPAIR_NODE, 1);
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_RELEASE));
    bus.drain();
    bus.gap_percent = 0;

    // Access outlives a network reset, and a block reset ends it and clears
    // both stages
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_ACCESS));
    fork
      bus.scan(CHAIN_BITS / 3);
      begin
        repeat (CHAIN_BITS / 6) @(negedge clk);
        bus.reset_request = 1;
      end
    join
    bus.idle(1);
    bus.network_reset(3);
    configure_node(REPAIR_NODE, 1'b1, 0, BUS_WIDTH - 1, 1);
    bus.scan(CHAIN_BITS + 5);
    bus.update(REPAIR_NODE, 1);
    bus.drain();
    bus.read_reg(0, INSTRUMENT_BASE + 16'(REG_STATUS), status);
    expect_equal("controller CHAIN_ACCESS after a network reset", status[ST_CHAIN_ACCESS], 1'b1);
    bus.block_reset(3);
    wait_repair_valid();
    bus.idle(1);
    bus.read_reg(0, INSTRUMENT_BASE + 16'(REG_STATUS), status);
    expect_equal("controller CHAIN_ACCESS after a block reset", status[ST_CHAIN_ACCESS], 1'b0);
    for (int s = 0; s < N_SRAMS; s++) begin
      expect_equal($sformatf("SRAM %0d repair pins after the block reset", s), sram_repair[s], 0);
    end
    configure_node(REPAIR_NODE, 1'b1, 0, BUS_WIDTH - 1, 1);
    bus.scan(4);
    bus.drain();
  endtask

  // Random traffic while the tester holds the repair chain
  task automatic test_random_access();
    wait_repair_valid();
    bus.idle(1);
    check_repair_pins = 1'b1;
    bus.set_frame_words(2);
    configure_random(2);
    configure_node(REPAIR_NODE, 1'b1, 1, $urandom_range(BUS_WIDTH - 1), 1, $urandom_range(2));
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_ACCESS));
    bus.gap_percent = 20;
    for (int round = 0; round < 8; round++) begin
      random_traffic(150, 3);
      bus.update(REPAIR_NODE, 1);
      bus.scan($urandom_range(CHAIN_BITS / 2, 1));
      bus.capture(REPAIR_NODE, $urandom_range(4));
    end
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_RELEASE));
    bus.drain();
    expect_true("repair chain strobes in the model", model.repair.updates > 0);
  endtask

  // ===========================================================================
  // Targets
  // ===========================================================================
  task automatic test_targets();
    longint in_cycle;
    longint out_cycle;
    int     run;
    int     longest;
    int     frames;
    longint shifts_before[N_CORES];
    longint min_shifts;
    longint max_shifts;

    // Latency from input to output of one word, counted in rising edges
    bus.idle(LATENCY + 2);
    fork
      bus.read_start(FIRST_CORE, NODE_ID, 1, 1'b0, begin_ignored);
      begin
        in_cycle = cycle_count;
        @(negedge clk);
        while (sn.out_valid !== 1'b1) @(negedge clk);
        out_cycle = cycle_count;
      end
    join
    bus.drain();
    $display("TARGET bus_latency_cycles value=%0d limit=%0d %s", out_cycle - in_cycle, LATENCY,
             (out_cycle - in_cycle == LATENCY) ? "PASS" : "FAIL");
    expect_equal("latency in cycles", out_cycle - in_cycle, LATENCY);

    // One word a cycle: a long packet with no gap comes out with no bubble
    bus.set_frame_words(1);
    configure_random(1);
    bus.idle(LATENCY + 2);
    longest = 0;
    fork
      bus.scan(400);
      begin
        run = 0;
        repeat (400 + HW + 2 * LATENCY) begin
          @(negedge clk);
          if (sn.out_valid === 1'b1) begin
            run++;
            if (run > longest) longest = run;
          end else begin
            run = 0;
          end
        end
      end
    join
    bus.drain();
    $display("TARGET bus_words_per_cycle value=%0.3f limit=1.000 %s",
             real'(longest) / real'(400 + HW), (longest >= 400 + HW) ? "PASS" : "FAIL");
    expect_true("every word of a packet without gaps in consecutive cycles", longest >= 400 + HW);

    // Exactly one shift per frame in every enabled node, with gaps
    bus.set_frame_words(3);
    configure_random(3);
    bus.drain();
    bus.gap_percent = 30;
    frames          = 0;
    foreach (shifts_before[i]) shifts_before[i] = dut_shifts[i];
    for (int p = 0; p < 10; p++) begin
      int count;
      count = $urandom_range(20, 1);
      bus.scan(count);
      frames += count;
    end
    bus.drain();
    bus.gap_percent = 0;
    min_shifts = dut_shifts[0] - shifts_before[0];
    max_shifts = min_shifts;
    foreach (shifts_before[i]) begin
      longint shifts;
      shifts = dut_shifts[i] - shifts_before[i];
      if (shifts < min_shifts) min_shifts = shifts;
      if (shifts > max_shifts) max_shifts = shifts;
    end
    $display("TARGET shifts_per_frame value=%0d..%0d/%0d limit=%0d/%0d %s", min_shifts, max_shifts,
             frames, frames, frames,
             (min_shifts == frames && max_shifts == frames) ? "PASS" : "FAIL");
    expect_true("one shift per frame in every enabled node",
                min_shifts == frames && max_shifts == frames);
  endtask

  // ===========================================================================
  // Counterexamples of the framing model
  // ===========================================================================
  // Word sequences start right after repair valid rises and have no gaps.
  // The fuses hold one session, so the chain tail is a 1 that a dropped
  // shift, which returns 0, cannot fake.
  task automatic model_applied_image(output bit_list image, input bit wait_valid = 1'b1);
    int next;
    image = rep_model.zero_image();
    image[0] = 1'b1;
    image[5] = 1'b1;
    image[CHAIN_BITS-1] = 1'b1;
    efuse.clear_all();
    rep_preload_session(0, image, next);
    bus.gap_percent = 0;
    bus.block_reset(2);
    if (wait_valid) wait_repair_valid();
  endtask

  function automatic word_t controller_command(command_e code);
    return word_t'(code);
  endfunction

  task automatic expect_controller(string what, word_t status_value, word_t status_mask,
                                   int result = -1, int command_code = -1);
    word_t value;
    bus.read_reg(0, INSTRUMENT_BASE + 16'(REG_STATUS), value);
    expect_equal($sformatf("%s: controller STATUS", what), value & status_mask, status_value);
    if (result >= 0) begin
      bus.read_reg(0, INSTRUMENT_BASE + 16'(REG_RESULT), value);
      expect_equal($sformatf("%s: controller RESULT", what), value,
                   word_t'(result) | (word_t'(command_code) << 8));
    end
  endtask

  // Reads the whole chain back through the node and compares it
  task automatic expect_chain(string what, bit_list expected);
    value_q words;
    longint first;
    first = bus.words_in + HW;
    for (int i = 0; i < CHAIN_BITS; i++) words.push_back(word_t'(expected[i]));
    bus.scan(CHAIN_BITS, words);
    bus.wait_output(first + CHAIN_BITS);
    for (int i = 0; i < CHAIN_BITS; i++) begin
      if (bus.out_words[first+i][0] !== expected[i]) begin
        expect_equal($sformatf("%s: chain bit %0d", what, i), bus.out_words[first+i][0], expected[i]);
        return;
      end
    end
    expect_true($sformatf("%s: chain read back", what), 1'b1);
  endtask

  // Access given by a write straight before the SCAN
  task automatic test_model_r5();
    bit_list image;
    bit_list after;
    longint  first;
    int      shifts;
    bit      head;
    model_applied_image(image);
    shifts = model.repair.shifts;
    head   = 1'($urandom());
    bus.write_reg(REPAIR_NODE, NODE_ENABLE, 32'd1);
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), controller_command(CMD_CHAIN_ACCESS));
    first = bus.words_in + HW;
    bus.scan(1, {word_t'(head)});
    bus.wait_output(first + 1);
    expect_equal("R5: tail returned by the first shift", bus.out_words[first][0], image[0]);
    expect_equal("R5: shifts reaching the chain", model.repair.shifts - shifts, 1);
    expect_controller("R5", word_t'(1) << ST_CHAIN_ACCESS,
                      (word_t'(1) << ST_CHAIN_ACCESS) | (word_t'(1) << ST_DROPPED) |
                      (word_t'(1) << ST_CMD_REFUSED), int'(RES_OK), int'(CMD_CHAIN_ACCESS));
    after = image[1:CHAIN_BITS-1];
    after.push_back(head);
    expect_chain("R5", after);
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), controller_command(CMD_CHAIN_RELEASE));
    bus.drain();
  endtask

  // A network reset in the cycle after the CHAIN_ACCESS write keeps the
  // access and clears the node's ENABLE and SLOT
  task automatic test_model_net_reset();
    bit_list image;
    longint  first;
    int      shifts;
    word_t   value;
    model_applied_image(image);
    configure_node(REPAIR_NODE, 1'b1, 0, BUS_WIDTH - 1, 1);
    shifts = model.repair.shifts;
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), controller_command(CMD_CHAIN_ACCESS));
    bus.network_reset(2);
    bus.write_reg(REPAIR_NODE, NODE_ENABLE, 32'd1);
    first = bus.words_in + HW;
    bus.scan(1, {32'd0});
    bus.wait_output(first + 1);
    expect_equal("network reset: tail on lane 0", bus.out_words[first][0], image[0]);
    expect_equal("network reset: shifts reaching the chain", model.repair.shifts - shifts, 1);
    bus.read_reg(REPAIR_NODE, NODE_SLOT, value);
    expect_equal("network reset: SLOT of the chain node", value, word_t'(SLOT_RESET));
    expect_controller("network reset", word_t'(1) << ST_CHAIN_ACCESS,
                      (word_t'(1) << ST_CHAIN_ACCESS) | (word_t'(1) << ST_DROPPED) |
                      (word_t'(1) << ST_CMD_REFUSED));
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), controller_command(CMD_CHAIN_RELEASE));
    bus.drain();
  endtask

  // CHAIN_ACCESS and CHAIN_RELEASE in consecutive data words
  task automatic test_model_access_release();
    bit_list image;
    value_q  values;
    longint  first;
    int      shifts;
    int      dropped;
    word_t   value;
    model_applied_image(image);
    shifts  = model.repair.shifts;
    dropped = controller.dropped_strobes;
    values  = {controller_command(CMD_CHAIN_ACCESS), controller_command(CMD_CHAIN_RELEASE)};
    bus.write(0, INSTRUMENT_BASE + 16'(REG_COMMAND), values, 1'b0);
    bus.write_reg(REPAIR_NODE, NODE_ENABLE, 32'd1);
    first = bus.words_in + HW;
    bus.scan(1, {32'd1});
    bus.wait_output(first + 1);
    expect_equal("access and release: tail of a dropped shift", bus.out_words[first][0], 1'b0);
    expect_equal("access and release: shifts reaching the chain", model.repair.shifts - shifts, 0);
    expect_equal("access and release: dropped strobes", controller.dropped_strobes - dropped, 1);
    expect_controller("access and release", word_t'(1) << ST_DROPPED,
                      (word_t'(1) << ST_CHAIN_ACCESS) | (word_t'(1) << ST_DROPPED) |
                      (word_t'(1) << ST_CMD_REFUSED), int'(RES_OK), int'(CMD_CHAIN_RELEASE));
    bus.read_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), value);
    expect_equal("access and release: COMMAND", value, word_t'(CMD_CHAIN_RELEASE));
    bus.drain();
  endtask

  // Frames of two words: the slot word 1 shifts on payload words 1 and 3,
  // and a header straight after the SCAN is decoded by every node
  task automatic test_model_frame2();
    bit_list image;
    value_q  words;
    longint  first;
    int      shifts;
    longint  core_shifts;
    word_t   value;
    model_applied_image(image);
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), controller_command(CMD_CHAIN_ACCESS));
    configure_node(REPAIR_NODE, 1'b1, 1, 0, 1);
    configure_core(0, 1'b1, 1, 1, 1);
    bus.drain();
    shifts      = model.repair.shifts;
    core_shifts = dut_shifts[0];

    bus.set_frame_words(2);
    words = {word_t'(!image[0]), word_t'(!image[0]), word_t'(!image[1]), word_t'(!image[1])};
    first = bus.words_in + HW;
    bus.scan(2, words);
    bus.read_start(BROADCAST, NODE_ID, 0, 1'b0, begin_ignored);
    bus.drain();
    for (int i = 0; i < 4; i++) begin
      logic expected;
      expected = (i % 2 == 1) ? image[i/2] : words[i][0];
      expect_equal($sformatf("frame of two words: lane 0 of payload word %0d", i),
                   bus.out_words[first+i][0], expected);
    end
    expect_equal("frame of two words: repair chain shifts", model.repair.shifts - shifts, 2);
    expect_equal("frame of two words: core 0 shifts", dut_shifts[0] - core_shifts, 2);
    for (int node = 0; node < N_CORES + FIRST_CORE; node++) begin
      expect_register(node, NODE_STATUS, 32'h2, 32'h2);
    end
    bus.write_reg(BROADCAST, NODE_STATUS, 32'hF);
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), controller_command(CMD_CHAIN_RELEASE));
    bus.read_reg(0, INSTRUMENT_BASE + 16'(REG_STATUS), value);
    expect_equal("frame of two words: DROPPED", value[ST_DROPPED], 1'b0);
    bus.drain();
  endtask

  // A failing header of count 0 as the first header after the reset
  task automatic test_model_error_line();
    int seen;
    bus.gap_percent = 0;
    fork
      bus.header(PKT_WRITE, 0, 0, 32'h8000_0000);
      begin
        seen = 0;
        while (seen < HW) begin
          @(negedge clk);
          #(SAMPLE_OFFSET);
          if (sn.out_valid === 1'b1) begin
            seen++;
            if (seen == HW) begin
              expect_true("o_sn_error high with the failing header's last word at the output",
                          sn.error === 1'b1);
            end else begin
              expect_true("o_sn_error low before the failing header's last word",
                          sn.error === 1'b0);
            end
          end else begin
            expect_true("o_sn_error low before the failing header leaves", sn.error === 1'b0);
          end
        end
      end
    join
    @(negedge clk);
    for (int i = 0; i < 6; i++) bus.put($urandom());
    bus.drain();
    expect_true("o_sn_error stays high", sn.error === 1'b1);
    bus.network_reset(2);
    expect_true("o_sn_error low after the network reset", sn.error === 1'b0);
    expect_register(FIRST_CORE, NODE_ID, expected_id(FIRST_CORE));
  endtask

  // CHAIN_ACCESS written while the autoload applies the session
  task automatic test_model_access_autoload();
    bit_list image;
    longint  first;
    int      shifts;
    int      dropped;
    model_applied_image(image, 1'b0);
    shifts  = model.repair.shifts;
    dropped = controller.dropped_strobes;
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), controller_command(CMD_CHAIN_ACCESS));
    expect_true("CHAIN_ACCESS written during the autoload", sn.repair_valid === 1'b0);
    bus.write_reg(REPAIR_NODE, NODE_ENABLE, 32'd1);
    first = bus.words_in + HW;
    bus.scan(1, {32'd0});
    bus.wait_output(first + 1);
    expect_equal("access in the autoload: tail of a dropped shift", bus.out_words[first][0], 1'b0);
    wait_repair_valid();
    bus.idle(2);
    expect_equal("access in the autoload: shifts reaching the chain", model.repair.shifts - shifts, 0);
    expect_equal("access in the autoload: dropped strobes", controller.dropped_strobes - dropped, 1);
    expect_controller("access in the autoload",
                      (word_t'(1) << ST_DROPPED) | (word_t'(1) << ST_CMD_REFUSED) |
                      (word_t'(1) << ST_REPAIR_VALID),
                      (word_t'(1) << ST_CHAIN_ACCESS) | (word_t'(1) << ST_DROPPED) |
                      (word_t'(1) << ST_CMD_REFUSED) | (word_t'(1) << ST_BUSY) |
                      (word_t'(1) << ST_REPAIR_VALID), int'(RES_OK), int'(CMD_NONE));
    bus.drain();
  endtask

  // Random controller commands between random packets, each followed by a
  // STATUS poll and a read of every controller register
  task automatic test_model_commands();
    bit_list image;
    longint  first;
    longint  finish;
    model_applied_image(image);
    configure_node(REPAIR_NODE, 1'b1, 0, 0, 1);
    bus.gap_percent = 20;
    for (int round = 0; round < 60; round++) begin
      command_t command;
      command = '0;
      case ($urandom_range(6))
        0, 1: command.code = CMD_CHAIN_ACCESS;
        2:    command.code = CMD_CHAIN_RELEASE;
        3:    command.code = CMD_LOAD;
        4: begin
          command.code   = CMD_READ_FUSE;
          command.word   = 16'($urandom_range(FUSE_BITS / 32));
          command.margin = 1'($urandom());
        end
        5:       command.code = CMD_PROGRAM;
        default: command.code = 4'($urandom_range(15, 6));
      endcase
      // A refused LOAD may end at once, so the command after it goes only
      // after a release
      if (command.code == CMD_LOAD && $urandom_range(1)) begin
        bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_RELEASE));
        bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), command);
        bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_ACCESS));
      end else begin
        bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), command);
      end
      rep_wait_idle(finish);
      bus.read_start(0, INSTRUMENT_BASE, 7, 1'b1, first);
      random_traffic(8, 2);
    end
    bus.write_reg(0, INSTRUMENT_BASE + 16'(REG_COMMAND), word_t'(CMD_CHAIN_RELEASE));
    bus.drain();
    expect_equal("commands written when the one before may have ended", controller.untimed_writes,
                 0);
    expect_true("controller reads predicted", controller.reads_known > 60);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  // Each test runs from an initial block of its own. A simulator that
  // inlines tasks would otherwise build one routine of every test, which
  // takes its compiler far too long.
  function automatic bit net_test_known(string name);
    case (name)
      "write", "read", "scan", "capture", "update", "count0", "status", "long", "back_to_back",
      "random", "header_single", "header_double", "reserved_type", "header_check",
      "network_reset", "block_reset", "chain_access", "random_access", "targets", "model_r5",
      "model_net_reset", "model_access_release", "model_frame2", "model_error_line",
      "model_access_autoload", "model_commands":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  initial begin
    wait (net_start);
    if (test_name == "write") begin
      test_write();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "read") begin
      test_read();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "scan") begin
      test_scan();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "capture") begin
      test_capture();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "update") begin
      test_update();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "count0") begin
      test_count0();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "status") begin
      test_status();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "long") begin
      test_long();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "back_to_back") begin
      test_back_to_back();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "random") begin
      test_random();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "header_single") begin
      test_header_single();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "header_double") begin
      test_header_double();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "reserved_type") begin
      test_reserved_type();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "header_check") begin
      test_header_check();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "network_reset") begin
      test_resets(1'b0);
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "block_reset") begin
      test_resets(1'b1);
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "chain_access") begin
      test_chain_access();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "random_access") begin
      test_random_access();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "targets") begin
      test_targets();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "model_r5") begin
      test_model_r5();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "model_net_reset") begin
      test_model_net_reset();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "model_access_release") begin
      test_model_access_release();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "model_frame2") begin
      test_model_frame2();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "model_error_line") begin
      test_model_error_line();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "model_access_autoload") begin
      test_model_access_autoload();
      net_done = 1'b1;
    end
  end

  initial begin
    wait (net_start);
    if (test_name == "model_commands") begin
      test_model_commands();
      net_done = 1'b1;
    end
  end
