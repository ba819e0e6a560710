// =============================================================================
// sn_reg_node_model_pkg.sv: register node reference model and packet stimulus
// =============================================================================

package sn_reg_node_model_pkg;
  import zmb_sn_pkg::*;

  // ---------------------------------------------------------------------------
  // Instrument map of the testbench
  // ---------------------------------------------------------------------------
  // Offsets 0x00 to 0x07, 0x80 and 0xFF hold writable words, 0x08 to 0x0B
  // read-only constants and 0x0C a read-only cycle counter. Every other offset
  // is unmapped and drives junk read data, which the node must not return.
  typedef enum int {
    INST_UNMAPPED,
    INST_WRITABLE,
    INST_CONSTANT,
    INST_COUNTER
  } inst_kind_e;

  localparam int INST_COUNTER_OFFSET = 'h0C;

  function automatic inst_kind_e inst_kind(int offset);
    if (offset <= 'h07 || offset == 'h80 || offset == 'hFF) return INST_WRITABLE;
    if (offset >= 'h08 && offset <= 'h0B) return INST_CONSTANT;
    if (offset == INST_COUNTER_OFFSET) return INST_COUNTER;
    return INST_UNMAPPED;
  endfunction

  function automatic bit [31:0] inst_constant(int offset);
    return 32'h5A00_0000 | 32'(offset * 32'h0001_0203);
  endfunction

  function automatic bit [31:0] inst_junk(int offset);
    return 32'hDEAD_0000 | 32'(offset);
  endfunction

  // ---------------------------------------------------------------------------
  // Header check
  // ---------------------------------------------------------------------------
  // Polynomial division of the 26 field bits, header bit 0 as the highest
  // power, by x^6 + x + 1. The remainder goes to bits 31:26 with its x^5
  // coefficient in bit 26.
  function automatic bit [5:0] crc6_remainder(bit [25:0] fields);
    bit [31:0] dividend;
    bit [ 5:0] remainder;
    dividend = '0;
    for (int i = 0; i < 26; i++) dividend[31-i] = fields[i];
    for (int power = 31; power >= 6; power--) begin
      if (dividend[power]) dividend ^= 32'h43 << (power - 6);
    end
    for (int k = 0; k < 6; k++) remainder[k] = dividend[5-k];
    return remainder;
  endfunction

  function automatic bit [31:0] make_header(int ptype, int addr, int count);
    bit [25:0] fields;
    fields = {16'(count), 6'(addr), 4'(ptype)};
    return {crc6_remainder(fields), fields};
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle model of one register node
  // ---------------------------------------------------------------------------
  // step() takes the bus input of one cycle in which the reset is high, sets
  // the register port expected in that cycle and the bus word expected at the
  // output one cycle later, and moves to the next cycle.
  class reg_node_model;
    int            bus_width;
    int            hw;
    int            node_address;

    // Node registers and error state
    bit     [ 3:0] status;
    int            frame_words;
    bit            error;

    // Framing
    bit            in_payload;
    int            header_sub;
    bit     [31:0] header_value;
    int            ptype;
    int            paddr;
    int            pcount;
    longint        remaining;
    longint        position;

    // Register access
    bit            write_here;
    bit            read_here;
    bit     [31:0] word_value;
    bit     [15:0] reg_addr;
    bit            increment;
    bit     [31:0] read_word;

    // Instrument shadow
    bit     [31:0] inst_value     [256];

    // Expectations of the cycle just stepped
    bit            exp_write;
    bit            exp_read;
    bit     [ 7:0] exp_offset;
    bit     [31:0] exp_wdata;
    bit     [31:0] out_data;

    // Counts for the test report
    int            writes_done;
    int            writes_refused;
    int            reads_done;
    int            headers_failed;
    int            packets;

    function new(int bus_width, int node_address);
      this.bus_width    = bus_width;
      this.hw           = 32 / bus_width;
      this.node_address = node_address;
      reset_node();
      reset_instrument();
    endfunction

    function void reset_node();
      status       = '0;
      frame_words  = 1;
      error        = 1'b0;
      in_payload   = 1'b0;
      header_sub   = 0;
      header_value = '0;
      write_here   = 1'b0;
      read_here    = 1'b0;
      exp_write    = 1'b0;
      exp_read     = 1'b0;
    endfunction

    function void reset_instrument();
      for (int i = 0; i < 256; i++) inst_value[i] = '0;
    endfunction

    function bit [31:0] bus_part(bit [31:0] value, int sub);
      return (value >> (sub * bus_width)) & ((64'd1 << bus_width) - 1);
    endfunction

    function bit [31:0] read_register(bit [15:0] addr, longint cycle);
      int offset;
      if (addr >= 16'h0100 && addr <= 16'h01FF) begin
        offset     = addr - 16'h0100;
        exp_read   = 1'b1;
        exp_offset = 8'(offset);
        case (inst_kind(
            offset
        ))
          INST_WRITABLE: return inst_value[offset];
          INST_CONSTANT: return inst_constant(offset);
          INST_COUNTER:  return 32'(cycle);
          default:       return '0;
        endcase
      end
      case (addr)
        16'h0000: return {8'(bus_width), 8'd0, 2'b00, 6'(node_address), 8'd1};
        16'h0001: return 32'(status);
        16'h0002: return 32'(frame_words);
        default:  return '0;
      endcase
    endfunction

    function void write_register(bit [15:0] addr, bit [31:0] value);
      bit refused;
      int offset;
      refused = 1'b1;
      if (addr >= 16'h0100 && addr <= 16'h01FF) begin
        offset     = addr - 16'h0100;
        exp_write  = 1'b1;
        exp_offset = 8'(offset);
        exp_wdata  = value;
        if (inst_kind(offset) == INST_WRITABLE) begin
          inst_value[offset] = value;
          refused            = 1'b0;
        end
      end else if (addr == 16'h0001) begin
        status  = status & ~value[3:0];
        refused = 1'b0;
      end else if (addr == 16'h0002 && value[7:0] != 0) begin
        frame_words = value[7:0];
        refused     = 1'b0;
      end
      if (refused) begin
        status[0] = 1'b1;
        writes_refused++;
      end else begin
        writes_done++;
      end
    endfunction

    function longint payload_words();
      case (ptype)
        1, 2:    return (longint'(pcount) + 1) * hw;
        3:       return longint'(pcount) * frame_words;
        default: return longint'(pcount);
      endcase
    endfunction

    function void step(bit valid, bit [31:0] data, longint cycle);
      bit [31:0] mask;
      int        word_number;
      int        sub;
      mask      = (64'd1 << bus_width) - 1;
      data      = data & mask;
      exp_write = 1'b0;
      exp_read  = 1'b0;
      out_data  = data;
      if (!valid || error) return;

      if (!in_payload) begin
        header_value = header_value | (data << (header_sub * bus_width));
        header_sub++;
        if (header_sub == hw) begin
          ptype  = header_value[3:0];
          paddr  = header_value[9:4];
          pcount = header_value[25:10];
          if (header_value[31:26] != crc6_remainder(
                  header_value[25:0]
              ) || ptype < 1 || ptype > 5) begin
            error = 1'b1;
            headers_failed++;
          end else begin
            packets++;
            write_here = ptype == 1 && (paddr == node_address || paddr == 63);
            read_here  = ptype == 2 && paddr == node_address;
            if (ptype == 2 && paddr == 63) status[1] = 1'b1;
            remaining  = payload_words();
            position   = 0;
            in_payload = remaining != 0;
          end
          header_sub   = 0;
          header_value = '0;
        end
        return;
      end

      if (ptype == 1 || ptype == 2) begin
        word_number = int'(position / hw);
        sub         = int'(position % hw);
        if (sub == 0) word_value = '0;
        word_value = word_value | (data << (sub * bus_width));
        if (word_number == 0) begin
          if (sub == hw - 1) begin
            reg_addr  = word_value[15:0];
            increment = word_value[16];
          end
        end else if (write_here) begin
          if (sub == hw - 1) begin
            write_register(reg_addr, word_value);
            if (increment) reg_addr++;
          end
        end else if (read_here) begin
          if (sub == 0) begin
            read_word = read_register(reg_addr, cycle);
            reads_done++;
          end
          out_data = bus_part(read_word, sub);
          if (sub == hw - 1 && increment) reg_addr++;
        end
      end
      position++;
      remaining--;
      if (remaining == 0) in_payload = 1'b0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Random packet
  // ---------------------------------------------------------------------------
  // Scalars only are randomized. The kind, target and register are rolled as
  // percentages and mapped in post_randomize, and the data words are filled
  // there too.
  typedef enum int {
    TARGET_NODE_ID,
    TARGET_NODE_STATUS,
    TARGET_NODE_FRAME_WORDS,
    TARGET_NODE_UNMAPPED,
    TARGET_INSTRUMENT,
    TARGET_ABOVE_WINDOW
  } reg_target_e;

  class sn_packet;
    rand int unsigned        kind_roll;
    rand int unsigned        target_roll;
    rand int unsigned        register_roll;
    rand int unsigned        count;
    rand int unsigned        offset;
    rand bit                 increment;
    rand int unsigned        error_roll;
    rand int unsigned        other_address;

    int                      error_percent;
    int                      node_address;
    int                      max_count;

    int                      ptype;
    int                      addr;
    bit               [15:0] reg_addr;
    bit               [31:0] data          [];
    bit                      bad_check;
    int                      flip_a;
    int                      flip_b;

    constraint c_rolls {
      kind_roll < 100;
      target_roll < 100;
      register_roll < 100;
      error_roll < 100;
      offset < 256;
      other_address < 63;
    }
    constraint c_count {count <= max_count;}

    function new(int node_address, int max_count, int error_percent);
      this.node_address  = node_address;
      this.max_count     = max_count;
      this.error_percent = error_percent;
    endfunction

    function void post_randomize();
      // Kind
      if (kind_roll < 38) ptype = 1;
      else if (kind_roll < 76) ptype = 2;
      else if (kind_roll < 86) ptype = 3;
      else if (kind_roll < 93) ptype = 4;
      else ptype = 5;
      if (count > 2 && kind_roll % 3 == 0) count = 0;

      // Target node
      if (target_roll < 60) addr = node_address;
      else if (target_roll < 80) addr = 63;
      else addr = (other_address == node_address) ? (node_address + 1) % 63 : other_address;

      // Register
      if (register_roll < 8) reg_addr = 16'h0000;
      else if (register_roll < 20) reg_addr = 16'h0001;
      else if (register_roll < 30) reg_addr = 16'h0002;
      else if (register_roll < 35) reg_addr = 16'(3 + offset % 253);
      else if (register_roll < 60) reg_addr = 16'h0100 + 16'(offset % 16);
      else if (register_roll < 75) reg_addr = 16'h0100 + 16'(offset);
      else if (register_roll < 80) reg_addr = 16'h01F8 + 16'(offset % 8);
      else if (register_roll < 85) reg_addr = 16'hFFFE + 16'(offset % 2);
      else if (register_roll < 92) reg_addr = 16'h00FE + 16'(offset % 4);
      else reg_addr = 16'h0200 + 16'(offset * 97);

      data = new[count];
      foreach (data[i]) begin
        data[i] = $urandom;
        // Small frame sizes keep the SCAN packets short
        if (reg_addr == 16'h0002 || (increment && reg_addr < 16'h0002))
          data[i] = data[i] & 32'hF000_0003;
      end

      // Header faults: a flipped check or field bit, or a reserved type
      bad_check = 1'b0;
      if (int'(error_roll) < error_percent) begin
        if (error_roll % 4 == 0) begin
          ptype = (error_roll % 8 == 0) ? 0 : 6 + int'(offset % 10);
        end else begin
          bad_check = 1'b1;
          flip_a    = int'(offset % 32);
          flip_b    = (error_roll % 2 == 0) ? -1 : int'((offset / 32 + 1 + offset) % 32);
          if (flip_b == flip_a) flip_b = -1;
        end
      end
    endfunction

    function bit [31:0] header();
      bit [31:0] value;
      value = make_header(ptype, addr, count);
      if (bad_check) begin
        value[flip_a] = ~value[flip_a];
        if (flip_b >= 0) value[flip_b] = ~value[flip_b];
      end
      return value;
    endfunction

    function bit [31:0] address_word();
      return {15'(data.size() * 32'h1357), increment, reg_addr};
    endfunction
  endclass

endpackage
