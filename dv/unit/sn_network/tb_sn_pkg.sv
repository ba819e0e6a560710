// =============================================================================
// tb_sn_pkg.sv: packet building for the scan network unit benches
// =============================================================================

package tb_sn_pkg;
  import zmb_sn_pkg::*;

  typedef logic [31:0] value_t;

  // ---------------------------------------------------------------------------
  // Header
  // ---------------------------------------------------------------------------
  // CRC-6 with x^6 + x + 1 over header bits 0 to 25, register from zero, the
  // final register stored most significant bit first from header bit 26
  function automatic logic [5:0] crc6(logic [25:0] fields);
    logic [5:0] register;
    logic       feedback;
    register = 6'd0;
    for (int bit_index = 0; bit_index < 26; bit_index++) begin
      feedback = register[5] ^ fields[bit_index];
      register = {register[4:0], 1'b0};
      if (feedback) register = register ^ 6'b000011;
    end
    return {register[0], register[1], register[2], register[3], register[4], register[5]};
  endfunction

  function automatic value_t make_header(int ptype, int addr, int count);
    logic [25:0] fields;
    fields = {16'(count), 6'(addr), 4'(ptype)};
    return {crc6(fields), fields};
  endfunction

  function automatic bit header_good(value_t header);
    return header[31:26] == crc6(header[25:0]);
  endfunction

  function automatic bit type_reserved(int ptype);
    return ptype == 0 || ptype > 5;
  endfunction

  // ---------------------------------------------------------------------------
  // Bus words
  // ---------------------------------------------------------------------------
  function automatic int words_per_value(int bus_width);
    return 32 / bus_width;
  endfunction

  // Part k of a 32-bit value on a bus of bus_width lanes, least significant
  // part first
  function automatic value_t value_part(value_t value, int bus_width, int part);
    value_t mask;
    mask = (bus_width == 32) ? 32'hFFFF_FFFF : (32'd1 << bus_width) - 32'd1;
    return (value >> (part * bus_width)) & mask;
  endfunction

  // Payload bus words of a packet as the specification counts them
  function automatic int payload_words(int ptype, int count, int bus_width, int frame_words);
    case (ptype)
      1, 2:    return (count + 1) * words_per_value(bus_width);
      3:       return count * frame_words;
      4, 5:    return count;
      default: return 0;
    endcase
  endfunction

endpackage
