// =============================================================================
// repair_model_pkg.sv: reference model of fuse sessions and autoload
// =============================================================================

package repair_model_pkg;

  typedef bit bits_q[$];
  typedef int ints_q[$];

  localparam int HEADER_FUSES = 32;
  localparam int CRC_FUSES = 16;
  localparam int TOKEN_FUSES = 9;

  // ---------------------------------------------------------------------------
  // Token code
  // ---------------------------------------------------------------------------
  // Tokens are kept as 9-bit values, fuse 0 (the kind) in bit 0
  function automatic ints_q encode(input bits_q image);
    ints_q tokens;
    int    position;
    int    zeros;
    int    value;
    position = 0;
    while (position < image.size()) begin
      if (image[position] == 1'b0) begin
        zeros = 0;
        while (position < image.size() && image[position] == 1'b0 && zeros < 256) begin
          zeros++;
          position++;
        end
        tokens.push_back(((zeros - 1) << 1) | 1);
      end else begin
        value = 0;
        for (int i = 0; i < 8; i++) begin
          if (position < image.size()) begin
            value |= int'(image[position]) << i;
            position++;
          end
        end
        tokens.push_back(value << 1);
      end
    end
    return tokens;
  endfunction

  // Decoding follows the rules of a correct payload: no run past the end of
  // the image and exactly chain_bits bits in all
  function automatic bit decode(input ints_q tokens, input int chain_bits, output bits_q image);
    int count;
    image.delete();
    count = 0;
    foreach (tokens[t]) begin
      if (count >= chain_bits) return 1'b0;
      if (tokens[t] & 1) begin
        int zeros;
        zeros = ((tokens[t] >> 1) & 8'hFF) + 1;
        if (count + zeros > chain_bits) return 1'b0;
        repeat (zeros) image.push_back(1'b0);
        count += zeros;
      end else begin
        for (int i = 0; i < 8 && count < chain_bits; i++) begin
          image.push_back(bit'((tokens[t] >> (i + 1)) & 1));
          count++;
        end
      end
    end
    return count == chain_bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic bit [15:0] crc16(input bits_q fuses);
    bit [15:0] crc;
    bit        top;
    crc = 16'hFFFF;
    foreach (fuses[i]) begin
      top = crc[15] ^ fuses[i];
      crc = crc << 1;
      if (top) crc ^= 16'h1021;
    end
    return crc;
  endfunction

  function automatic bit [7:0] header_crc(input bit [23:0] fields);
    bit [7:0] crc;
    bit       top;
    bit [7:0] stored;
    crc = 8'h00;
    for (int i = 0; i < 24; i++) begin
      top = crc[7] ^ fields[i];
      crc = crc << 1;
      if (top) crc ^= 8'h07;
    end
    for (int i = 0; i < 8; i++) stored[i] = crc[7-i];
    return stored;
  endfunction

  function automatic bit [31:0] make_header(input int length);
    bit [23:0] fields;
    fields = {16'(length), 8'hA5};
    return {header_crc(fields), fields};
  endfunction

  // ---------------------------------------------------------------------------
  // Session
  // ---------------------------------------------------------------------------
  function automatic bits_q session_of_tokens(input ints_q tokens);
    bits_q        fuses;
    bit    [31:0] header;
    bit    [15:0] crc;
    header = make_header(tokens.size() * TOKEN_FUSES);
    for (int i = 0; i < HEADER_FUSES; i++) fuses.push_back(header[i]);
    foreach (tokens[t]) begin
      for (int i = 0; i < TOKEN_FUSES; i++) fuses.push_back(bit'((tokens[t] >> i) & 1));
    end
    crc = crc16(fuses);
    for (int i = 15; i >= 0; i--) fuses.push_back(crc[i]);
    return fuses;
  endfunction

  function automatic bits_q session(input bits_q image);
    return session_of_tokens(encode(image));
  endfunction

  function automatic bit all_zero(input bits_q image);
    foreach (image[i]) if (image[i]) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Autoload
  // ---------------------------------------------------------------------------
  typedef enum int {
    END_ZERO,
    END_FULL,
    END_HEADER_ERROR
  } list_end_e;

  class load_outcome;
    int        passed;
    int        failed;
    bit        found;
    int        last_start;
    bits_q     image;
    bit        fallback;
    list_end_e list_end;
    int        fuse_end;
  endclass

  // Walks the list as the specification describes it, over the fuses as a
  // normal read gives them
  function automatic load_outcome load(input bits_q fuses, input int chain_bits);
    load_outcome outcome;
    int          start;
    bit          failed_after;
    outcome            = new();
    outcome.passed     = 0;
    outcome.failed     = 0;
    outcome.found      = 1'b0;
    outcome.last_start = 0;
    failed_after       = 1'b0;
    start              = 0;
    forever begin
      bit    [31:0] header;
      int           length;
      bits_q        body;
      ints_q        tokens;
      bits_q        image;
      bit           good;
      if (fuses.size() - start < HEADER_FUSES) begin
        outcome.list_end = END_FULL;
        break;
      end
      for (int i = 0; i < HEADER_FUSES; i++) header[i] = fuses[start+i];
      if (header == 0) begin
        outcome.list_end = END_ZERO;
        break;
      end
      length = header[23:8];
      if (header[7:0] != 8'hA5 || header[31:24] != header_crc(
              header[23:0]
          ) || start + HEADER_FUSES + CRC_FUSES + length > fuses.size()) begin
        outcome.list_end = END_HEADER_ERROR;
        outcome.failed++;
        if (outcome.found) failed_after = 1'b1;
        break;
      end
      for (int i = 0; i < HEADER_FUSES + length + CRC_FUSES; i++) body.push_back(fuses[start+i]);
      good = (crc16(body) == 16'h0000) && (length % TOKEN_FUSES == 0);
      if (good) begin
        for (int t = 0; t < length / TOKEN_FUSES; t++) begin
          int value;
          value = 0;
          for (int i = 0; i < TOKEN_FUSES; i++) begin
            value |= int'(fuses[start+HEADER_FUSES+t*TOKEN_FUSES+i]) << i;
          end
          tokens.push_back(value);
        end
        good = decode(tokens, chain_bits, image);
      end
      if (good) begin
        outcome.passed++;
        outcome.found      = 1'b1;
        outcome.last_start = start;
        outcome.image      = image;
        failed_after       = 1'b0;
      end else begin
        outcome.failed++;
        if (outcome.found) failed_after = 1'b1;
      end
      start += HEADER_FUSES + length + CRC_FUSES;
    end
    outcome.fuse_end = start;
    outcome.fallback = outcome.found && failed_after;
    return outcome;
  endfunction

endpackage
