// =============================================================================
// tb_background_gen.sv: background patterns against the model
// =============================================================================

// -----------------------------------------------------------------------------
// One width
// -----------------------------------------------------------------------------
module background_gen_check #(
    parameter int WIDTH = 72
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_checks
);

  logic [      3:0] index;
  logic             invert;
  logic [WIDTH-1:0] pattern;
  logic             index_valid;

  zmb_background_gen #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_index      (index),
      .i_invert     (invert),
      .o_pattern    (pattern),
      .o_index_valid(index_valid)
  );

  // ceil(log2 WIDTH) + 1, counted without $clog2
  function automatic int pattern_count();
    int bits;
    bits = 0;
    while ((1 << bits) < WIDTH) bits++;
    return bits + 1;
  endfunction

  function automatic logic [WIDTH-1:0] model(int pattern_index, bit inverse);
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) begin
      word[i] = (pattern_index == 0) ? 1'b0 : 1'((i >> (pattern_index - 1)) & 1);
    end
    return inverse ? ~word : word;
  endfunction

  task automatic fail(string reason);
    $display("TEST FAILED: WIDTH %0d: %s", WIDTH, reason);
    $fatal(1, "TEST FAILED: WIDTH %0d: %s", WIDTH, reason);
  endtask

  initial begin
    logic [WIDTH-1:0] seen      [16];
    int               count;
    bit               separated;
    o_done   = 1'b0;
    o_checks = 0;
    index    = '0;
    invert = 1'b0;
    count  = pattern_count();
    @(posedge i_rst_n);

    // Every index, both polarities
    for (int k = 0; k < 16; k++) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        @(negedge i_clk);
        index  = 4'(k);
        invert = 1'(inverse);
        @(posedge i_clk);
        if (index_valid !== (k < count)) fail($sformatf("index %0d valid %0b", k, index_valid));
        o_checks++;
        if (k < count) o_checks++;
        if (k < count && pattern !== model(k, 1'(inverse)))
          fail($sformatf(
               "index %0d invert %0d pattern %h expected %h",
               k,
               inverse,
               pattern,
               model(
                   k, 1'(inverse)
               )
               ));
        if (inverse == 0) seen[k] = pattern;
        else if (k < count && pattern !== ~seen[k]) fail($sformatf("index %0d inverse", k));
        if (inverse == 1 && k < count) o_checks++;
      end
    end

    // Every pair of bit positions differs in some valid pattern
    for (int a = 0; a < WIDTH; a++) begin
      for (int b = a + 1; b < WIDTH; b++) begin
        separated = 1'b0;
        for (int k = 0; k < count; k++) begin
          if (seen[k][a] != seen[k][b]) separated = 1'b1;
        end
        if (!separated) fail($sformatf("bits %0d and %0d never differ", a, b));
        o_checks++;
      end
    end

    o_done = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------
module tb_background_gen;

  localparam int WIDTH_COUNT = 7;
  localparam int WATCHDOG_CYCLES = 10_000;

  logic                   clk;
  logic                   rst_n;
  logic [WIDTH_COUNT-1:0] done;
  int                     checks [WIDTH_COUNT];
  int                     cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  background_gen_check #(
      .WIDTH(72)
  ) u_width_72 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[0]),
      .o_checks(checks[0])
  );
  background_gen_check #(
      .WIDTH(5)
  ) u_width_5 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[1]),
      .o_checks(checks[1])
  );
  background_gen_check #(
      .WIDTH(13)
  ) u_width_13 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[2]),
      .o_checks(checks[2])
  );
  background_gen_check #(
      .WIDTH(8)
  ) u_width_8 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[3]),
      .o_checks(checks[3])
  );
  background_gen_check #(
      .WIDTH(2)
  ) u_width_2 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[4]),
      .o_checks(checks[4])
  );
  background_gen_check #(
      .WIDTH(64)
  ) u_width_64 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[5]),
      .o_checks(checks[5])
  );
  background_gen_check #(
      .WIDTH(1)
  ) u_width_1 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[6]),
      .o_checks(checks[6])
  );

  initial begin
    int compared;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    // Sum the counts one edge after the last done, because a count and done
    // set in one time step reach this block in either order.
    @(posedge clk);
    compared = 0;
    foreach (checks[i]) compared += checks[i];
    $display("TEST PASSED (%0d checks)", compared);
    $finish;
  end

  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) $fatal(1, "TEST FAILED: watchdog");
    end
  end

endmodule
