// =============================================================================
// tb_sn_pkg.sv: packet driver and collector of the scan network
// =============================================================================

package tb_sn_pkg;
  import zmb_sn_pkg::*;

  typedef logic [31:0] value_q[$];

  // ---------------------------------------------------------------------------
  // Header and address words
  // ---------------------------------------------------------------------------
  // The check is computed here on its own rather than taken from the design
  // package, so a fault in the package function cannot hide in both.
  function automatic logic [HCHECK_W-1:0] tb_header_check(input logic [HFIELDS_W-1:0] fields);
    logic [HCHECK_W-1:0] crc;
    logic [HCHECK_W-1:0] check;
    logic                feedback;
    crc = '0;
    for (int i = 0; i < HFIELDS_W; i++) begin
      feedback = crc[HCHECK_W-1] ^ fields[i];
      crc      = crc << 1;
      if (feedback) crc = crc ^ 6'b00_0011;
    end
    for (int i = 0; i < HCHECK_W; i++) check[i] = crc[HCHECK_W-1-i];
    return check;
  endfunction

  function automatic word_t make_header(input logic [TYPE_W-1:0] ptype, input node_addr_t addr,
                                        input count_t count);
    logic [HFIELDS_W-1:0] fields;
    fields = {count, addr, ptype};
    return {tb_header_check(fields), fields};
  endfunction

  function automatic word_t make_address(input reg_addr_t addr, input bit increment);
    return {15'd0, increment, addr};
  endfunction

  // ===========================================================================
  // Bus driver and collector
  // ===========================================================================
  // Every task starts and ends at a falling clock edge with valid low. Words
  // are counted at the sample point, one step before the rising edge, and both
  // counts restart when either reset is low, so input word k of the stream
  // comes out as output word k.
  class sn_bus;
    virtual tb_sn_if        vif;
    int                     bus_width;
    int                     hw;
    logic            [31:0] lane_mask;
    int                     frame_words;
    int                     sample_offset;
    int                     timeout_cycles;
    int                     errors;

    // Valid gaps
    int                     gap_percent;
    int                     gap_max;
    int                     forced_gaps    [$];

    // Reset at a word position: 1 network, 2 block. The rest of the packet
    // is then skipped, so the next header follows the reset directly.
    int                     reset_request;
    int                     reset_cycles;
    bit                     aborted;

    // Stream since the last reset
    longint                 words_in;
    longint                 words_out;
    logic            [31:0] out_words      [$];

    function new(virtual tb_sn_if vif, int bus_width, int sample_offset = 4);
      this.vif            = vif;
      this.bus_width      = bus_width;
      this.hw             = 32 / bus_width;
      this.lane_mask      = (bus_width == 32) ? 32'hFFFF_FFFF : (32'd1 << bus_width) - 1;
      this.frame_words    = 1;
      this.sample_offset  = sample_offset;
      this.timeout_cycles = 200000;
      this.errors         = 0;
      this.gap_percent    = 0;
      this.gap_max        = 3;
      this.reset_request  = 0;
      this.reset_cycles   = 2;
      this.aborted        = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Collector
    // -------------------------------------------------------------------------
    task automatic monitor();
      forever begin
        @(negedge vif.clk);
        #(sample_offset);
        if (!(vif.rst_n && vif.sn_rst_n)) begin
          words_in  = 0;
          words_out = 0;
          out_words.delete();
        end else begin
          if (vif.valid) words_in++;
          if (vif.out_valid) begin
            out_words.push_back(vif.out_data & lane_mask);
            words_out++;
          end
        end
      end
    endtask

    // 32-bit value from HW output words starting at output word index
    function automatic word_t out_value(longint index);
      word_t value;
      value = '0;
      for (int s = 0; s < hw; s++) begin
        value |= word_t'(out_words[index+s] & lane_mask) << (s * bus_width);
      end
      return value;
    endfunction

    task automatic wait_output(longint count);
      int cycles;
      cycles = 0;
      while (words_out < count && cycles < timeout_cycles) begin
        @(negedge vif.clk);
        cycles++;
      end
      if (words_out < count) begin
        errors++;
        $error("%0d output words awaited, %0d seen", count, words_out);
      end
    endtask

    // Waits until every word given has left the network
    task automatic drain();
      wait_output(words_in);
      repeat (2) @(negedge vif.clk);
    endtask

    // -------------------------------------------------------------------------
    // Bus words
    // -------------------------------------------------------------------------
    function automatic int next_gap();
      if (forced_gaps.size() != 0) return forced_gaps.pop_front();
      if (gap_percent > 0 && $urandom_range(99) < gap_percent) return $urandom_range(gap_max, 1);
      return 0;
    endfunction

    task automatic idle(int cycles);
      repeat (cycles) begin
        vif.valid = 1'b0;
        vif.data  = $urandom() & lane_mask;
        @(negedge vif.clk);
      end
    endtask

    // Idle data is random, so a node that reads data without valid shows up
    task automatic put(logic [31:0] bus_word);
      if (aborted) return;
      idle(next_gap());
      if (reset_request != 0) begin
        reset_at_word(bus_word);
        return;
      end
      vif.valid = 1'b1;
      vif.data  = bus_word & lane_mask;
      @(negedge vif.clk);
      vif.valid = 1'b0;
      vif.data  = $urandom() & lane_mask;
    endtask

    // Valid words go on while the reset is low, and are dropped
    task automatic reset_at_word(logic [31:0] bus_word);
      if (reset_request == 2) vif.rst_n = 1'b0;
      else vif.sn_rst_n = 1'b0;
      vif.valid = 1'b1;
      vif.data  = bus_word & lane_mask;
      repeat (reset_cycles) begin
        @(negedge vif.clk);
        vif.data = $urandom() & lane_mask;
      end
      vif.rst_n     = 1'b1;
      vif.sn_rst_n  = 1'b1;
      vif.valid     = 1'b0;
      reset_request = 0;
      aborted       = 1'b1;
      frame_words   = 1;
    endtask

    task automatic put_value(word_t value);
      for (int s = 0; s < hw; s++) put(value >> (s * bus_width));
    endtask

    // -------------------------------------------------------------------------
    // Packets
    // -------------------------------------------------------------------------
    task automatic header(logic [TYPE_W-1:0] ptype, node_addr_t addr, count_t count,
                          word_t flip = '0);
      aborted = 1'b0;
      put_value(make_header(ptype, addr, count) ^ flip);
    endtask

    task automatic write(node_addr_t node, reg_addr_t addr, value_q values, bit increment = 1'b1);
      header(PKT_WRITE, node, count_t'(values.size()));
      put_value(make_address(addr, increment));
      foreach (values[i]) put_value(values[i]);
    endtask

    // Sends a READ and returns the output index of its first placeholder word
    task automatic read_start(node_addr_t node, reg_addr_t addr, int count, bit increment,
                              output longint first);
      header(PKT_READ, node, count_t'(count));
      put_value(make_address(addr, increment));
      first = words_in;
      for (int i = 0; i < count * hw; i++) put($urandom());
    endtask

    task automatic read_collect(longint first, int count, output value_q values);
      values.delete();
      wait_output(first + count * hw);
      for (int j = 0; j < count; j++) values.push_back(out_value(first + j * hw));
    endtask

    task automatic read(node_addr_t node, reg_addr_t addr, int count, bit increment,
                        output value_q values);
      longint first;
      read_start(node, addr, count, increment, first);
      read_collect(first, count, values);
    endtask

    task automatic write_reg(node_addr_t node, reg_addr_t addr, word_t value);
      value_q values;
      values.push_back(value);
      write(node, addr, values, 1'b0);
    endtask

    task automatic read_reg(node_addr_t node, reg_addr_t addr, output word_t value);
      value_q values;
      read(node, addr, 1, 1'b0, values);
      value = values[0];
    endtask

    // Frames beyond the words given are filled with random words
    task automatic scan(int frames, value_q words = {});
      header(PKT_SCAN, BROADCAST, count_t'(frames));
      for (int i = 0; i < frames * frame_words; i++) begin
        put(i < words.size() ? words[i] : $urandom());
      end
    endtask

    task automatic capture(node_addr_t node, int count);
      header(PKT_CAPTURE, node, count_t'(count));
      for (int i = 0; i < count; i++) put($urandom());
    endtask

    task automatic update(node_addr_t node, int count);
      header(PKT_UPDATE, node, count_t'(count));
      for (int i = 0; i < count; i++) put($urandom());
    endtask

    // FRAME_WORDS is written by broadcast, so every node frames alike
    task automatic set_frame_words(int words);
      write_reg(BROADCAST, NODE_FRAME_WORDS, word_t'(words));
      frame_words = words;
    endtask

    // -------------------------------------------------------------------------
    // Resets
    // -------------------------------------------------------------------------
    task automatic network_reset(int cycles = 2);
      vif.sn_rst_n = 1'b0;
      idle(cycles);
      vif.sn_rst_n = 1'b1;
      frame_words  = 1;
    endtask

    task automatic block_reset(int cycles = 2);
      vif.rst_n = 1'b0;
      idle(cycles);
      vif.rst_n   = 1'b1;
      frame_words = 1;
    endtask
  endclass

  // ===========================================================================
  // Random packet
  // ===========================================================================
  // Writes stay off FRAME_WORDS and the instrument, so framing stays common
  // and no command starts
  class sn_packet;
    rand logic       [TYPE_W-1:0] ptype;
    rand node_addr_t              addr;
    rand int                      count;
    rand reg_addr_t               reg_addr;
    rand bit                      increment;
    int                           nodes;
    value_q                       values;

    constraint c_type {ptype inside {PKT_WRITE, PKT_READ, PKT_SCAN, PKT_CAPTURE, PKT_UPDATE};}
    constraint c_count {count inside {[0 : 6]};}
    constraint c_addr {addr < nodes || addr == BROADCAST;}
    constraint c_register {
      reg_addr inside {[16'h0000 : 16'h0001], [16'h0003 : 16'h0007]};
      ptype == PKT_WRITE && increment -> reg_addr > 16'h0002;
    }

    function new(int nodes = 64);
      this.nodes = nodes;
    endfunction

    function void post_randomize();
      values.delete();
      for (int i = 0; i < count; i++) values.push_back($urandom());
    endfunction

    task automatic send(sn_bus bus);
      case (ptype)
        PKT_WRITE:   bus.write(addr, reg_addr, values, increment);
        PKT_READ: begin
          longint first;
          bus.read_start(addr, reg_addr, count, increment, first);
        end
        PKT_SCAN:    bus.scan(count, values);
        PKT_CAPTURE: bus.capture(addr, count);
        PKT_UPDATE:  bus.update(addr, count);
        default:     bus.header(ptype, addr, count_t'(count));
      endcase
    endtask
  endclass

endpackage
