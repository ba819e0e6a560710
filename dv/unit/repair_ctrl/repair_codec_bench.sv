// =============================================================================
// repair_codec_bench.sv: token encoder and decoder against the model
// =============================================================================

module repair_codec_bench #(
    parameter int CHAIN_BITS = 108,
    parameter int ROUNDS     = 40
) (
    input  logic clk,
    input  logic start,
    output logic finished,
    output int   checks,
    output int   errors
);
  import zmb_repair_pkg::*;
  import repair_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  class image_item;
    rand int unsigned ones_per_256;
    rand int unsigned valid_percent;
    rand int unsigned ready_percent;
    bits_q            image;

    constraint c_density {ones_per_256 inside {[0 : 256]};}
    constraint c_flow {
      valid_percent inside {[30 : 100]};
      ready_percent inside {[30 : 100]};
    }

    function void post_randomize();
      image.delete();
      for (int i = 0; i < CHAIN_BITS; i++) begin
        image.push_back(($urandom_range(255) < ones_per_256) ? 1'b1 : 1'b0);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Encoder and decoder
  // ---------------------------------------------------------------------------
  logic               enc_start = 1'b0;
  logic               enc_bit_valid = 1'b0;
  logic               enc_bit = 1'b0;
  logic               enc_bit_ready;
  logic               enc_token_valid;
  logic [TOKEN_W-1:0] enc_token;
  logic               enc_token_ready = 1'b0;
  logic               enc_done;
  logic               enc_session = 1'b0;
  logic [       31:0] enc_header = '0;
  logic [       15:0] enc_base = '0;
  logic               seg_valid;
  logic [       31:0] seg_bits;
  logic [        5:0] seg_len;
  logic [       15:0] seg_addr;
  logic               seg_ready = 1'b0;
  logic               session_done;

  logic               dec_start = 1'b0;
  logic               dec_count_only = 1'b0;
  logic               dec_token_valid = 1'b0;
  logic [TOKEN_W-1:0] dec_token = '0;
  logic               dec_token_pair = 1'b0;
  logic [TOKEN_W-1:0] dec_token_next = '0;
  logic               dec_token_ready;
  logic               dec_bit_valid;
  logic               dec_bit;
  logic               dec_complete;
  logic               dec_error;
  logic               rst_n = 1'b0;

  zmb_repair_encoder #(
      .CHAIN_BITS(CHAIN_BITS)
  ) u_encoder (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (enc_start),
      .i_bit_valid   (enc_bit_valid),
      .i_bit         (enc_bit),
      .o_bit_ready   (enc_bit_ready),
      .o_token_valid (enc_token_valid),
      .o_token       (enc_token),
      .i_token_ready (enc_token_ready),
      .o_done        (enc_done),
      .i_session     (enc_session),
      .i_header      (enc_header),
      .i_base        (enc_base),
      .o_seg_valid   (seg_valid),
      .o_seg_bits    (seg_bits),
      .o_seg_len     (seg_len),
      .o_seg_addr    (seg_addr),
      .i_seg_ready   (seg_ready),
      .o_session_done(session_done)
  );

  zmb_repair_decoder #(
      .CHAIN_BITS(CHAIN_BITS)
  ) u_decoder (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_restart       (1'b0),
      .i_restart_addr  ('0),
      .i_restart_last  ('0),
      .i_restart_margin(1'b0),
      .i_stream_on     (1'b0),
      .i_consume       ('0),
      .o_read_valid    (),
      .o_read_addr     (),
      .o_read_margin   (),
      .i_read_ready    (1'b0),
      .i_done          (1'b0),
      .i_timeout       (1'b0),
      .i_rdata         ('0),
      .o_window        (),
      .o_fill          (),
      .o_inflight      (),
      .i_start         (dec_start),
      .i_count_only    (dec_count_only),
      .i_token_valid   (dec_token_valid),
      .i_token         (dec_token),
      .i_token_pair    (dec_token_pair),
      .i_token_next    (dec_token_next),
      .o_token_ready   (dec_token_ready),
      .o_bit_valid     (dec_bit_valid),
      .o_bit           (dec_bit),
      .o_complete      (dec_complete),
      .o_error         (dec_error)
  );

  function automatic string show(input ints_q tokens);
    string text;
    text = "";
    foreach (tokens[t])
    text = {text, $sformatf(" %s%0d", (tokens[t] & 1) ? "R" : "L", tokens[t] >> 1)};
    return text;
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("ERROR at %0t: CHAIN_BITS %0d: %s", $time, CHAIN_BITS, what);
  endtask

  // ---------------------------------------------------------------------------
  // Encoder run
  // ---------------------------------------------------------------------------
  task automatic run_encoder(input bits_q image, input int valid_percent, input int ready_percent);
    ints_q expected;
    ints_q seen;
    int    position;
    int    cycles;
    expected = encode(image);
    position = 0;
    cycles   = 0;
    @(negedge clk);
    enc_start = 1'b1;
    @(negedge clk);
    enc_start = 1'b0;
    while (!(enc_done && position == CHAIN_BITS)) begin
      enc_bit_valid   = (position < CHAIN_BITS) && ($urandom_range(99) < valid_percent);
      enc_bit         = (position < CHAIN_BITS) ? image[position] : 1'bx;
      enc_token_ready = ($urandom_range(99) < ready_percent);
      @(posedge clk);
      if (enc_bit_valid && enc_bit_ready) position++;
      if (enc_token_valid && enc_token_ready) seen.push_back(int'(enc_token));
      @(negedge clk);
      cycles++;
      if (cycles > 20 * CHAIN_BITS + 100) begin
        fail("encoder did not finish");
        break;
      end
    end
    enc_bit_valid   = 1'b0;
    enc_token_ready = 1'b0;
    checks++;
    if (seen != expected) begin
      fail($sformatf("tokens differ\n  expected%s\n  seen    %s", show(expected), show(seen)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Session run
  // ---------------------------------------------------------------------------
  // The segments must give the model's session fuses in order, each at the
  // address after the last one
  task automatic run_session(input bits_q image, input int valid_percent, input int ready_percent);
    bits_q expected;
    bits_q seen;
    int    position;
    int    cycles;
    int    address;
    expected = session(image);
    position = 0;
    cycles   = 0;
    address  = $urandom_range(1000);
    @(negedge clk);
    enc_start   = 1'b1;
    enc_base    = 16'(address);
    enc_header  = make_header(encode(image).size() * TOKEN_FUSES);
    enc_session = 1'b1;
    @(negedge clk);
    enc_start = 1'b0;
    while (!session_done) begin
      enc_bit_valid = (position < CHAIN_BITS) && ($urandom_range(99) < valid_percent);
      enc_bit       = (position < CHAIN_BITS) ? image[position] : 1'bx;
      seg_ready     = ($urandom_range(99) < ready_percent);
      @(posedge clk);
      if (enc_bit_valid && enc_bit_ready) position++;
      if (seg_valid && seg_ready) begin
        if (int'(seg_addr) != address)
          fail($sformatf("segment at %0d, expected %0d", seg_addr, address));
        for (int i = 0; i < seg_len; i++) seen.push_back(seg_bits[i]);
        address += seg_len;
      end
      @(negedge clk);
      cycles++;
      if (cycles > 20 * CHAIN_BITS + 100) begin
        fail("session did not finish");
        break;
      end
    end
    enc_bit_valid = 1'b0;
    seg_ready     = 1'b0;
    enc_session   = 1'b0;
    checks++;
    if (seen != expected) fail("session fuses differ from the model");
  endtask

  // ---------------------------------------------------------------------------
  // Decoder run
  // ---------------------------------------------------------------------------
  task automatic run_decoder(input ints_q tokens, input bit count_only, input int valid_percent);
    bits_q expected;
    bits_q seen;
    bit    expected_ok;
    bit    seen_ok;
    int    index;
    int    cycles;
    expected_ok = decode(tokens, CHAIN_BITS, expected);
    index       = 0;
    cycles      = 0;
    @(negedge clk);
    dec_start      = 1'b1;
    dec_count_only = count_only;
    @(negedge clk);
    dec_start = 1'b0;
    forever begin
      // The count-only pass takes two tokens in about half the cycles
      dec_token_valid = (index < tokens.size()) && ($urandom_range(99) < valid_percent);
      dec_token = (index < tokens.size()) ? TOKEN_W'(tokens[index]) : '0;
      dec_token_pair  = dec_token_valid && count_only && (index + 1 < tokens.size())
          && ($urandom_range(1) == 1);
      dec_token_next = dec_token_pair ? TOKEN_W'(tokens[index+1]) : '0;
      @(posedge clk);
      if (dec_bit_valid) seen.push_back(dec_bit);
      if (dec_token_valid && dec_token_ready && !dec_error) index += dec_token_pair ? 2 : 1;
      @(negedge clk);
      cycles++;
      if (dec_error) break;
      if (index == tokens.size() && !dec_bit_valid) break;
      if (cycles > 20 * CHAIN_BITS + 100) begin
        fail("decoder did not finish");
        break;
      end
    end
    dec_token_valid = 1'b0;
    dec_token_pair = 1'b0;
    seen_ok = dec_complete && !dec_error;
    checks++;
    if (seen_ok != expected_ok) begin
      fail($sformatf("decoder verdict %0d, model %0d, tokens%s", seen_ok, expected_ok, show(tokens)
           ));
    end else if (expected_ok && !count_only && seen != expected) begin
      fail($sformatf("decoded image differs, tokens%s", show(tokens)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Token lists that break a rule
  // ---------------------------------------------------------------------------
  function automatic ints_q spoil(input ints_q tokens, input int kind);
    ints_q bad;
    bad = tokens;
    case (kind)
      0: bad.push_back(1);
      1: void'(bad.pop_back());
      2: bad[bad.size()-1] = ((255) << 1) | 1;
      3: bad.push_back(0);
      4: bad[0] = bad[0] ^ 1;
      default: bad.insert(0, 1);
    endcase
    return bad;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    image_item item;
    bits_q     image;
    finished = 1'b0;
    checks   = 0;
    errors   = 0;
    item     = new();
    wait (start);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Fixed images
    for (int kind = 0; kind < 6; kind++) begin
      image.delete();
      for (int i = 0; i < CHAIN_BITS; i++) begin
        case (kind)
          0: image.push_back(1'b0);
          1: image.push_back(1'b1);
          2: image.push_back((i == 0 || i == 257) ? 1'b1 : 1'b0);
          3: image.push_back((i == 0 || i == 258) ? 1'b1 : 1'b0);
          4: image.push_back((i == CHAIN_BITS - 1) ? 1'b1 : 1'b0);
          default: image.push_back((i % 9 == 0) ? 1'b1 : 1'b0);
        endcase
      end
      run_encoder(image, 100, 100);
      run_encoder(image, 60, 50);
      run_session(image, 100, 100);
      run_decoder(encode(image), 1'b0, 100);
      run_decoder(encode(image), 1'b1, 100);
    end

    // Random images and flow control
    for (int round = 0; round < ROUNDS; round++) begin
      if (!item.randomize()) fail("randomize failed");
      run_encoder(item.image, item.valid_percent, item.ready_percent);
      run_session(item.image, item.valid_percent, item.ready_percent);
      run_decoder(encode(item.image), 1'b0, item.valid_percent);
      run_decoder(encode(item.image), 1'b1, item.valid_percent);
      run_decoder(spoil(encode(item.image), round % 6), round % 2 == 1, item.valid_percent);
    end

    finished = 1'b1;
  end

endmodule
