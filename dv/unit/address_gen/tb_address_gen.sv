// =============================================================================
// tb_address_gen.sv: address generator walks against the model
// =============================================================================

// -----------------------------------------------------------------------------
// One geometry
// -----------------------------------------------------------------------------
module address_gen_check
  import zmb_pkg::*;
  import tb_walk_model_pkg::*;
#(
    parameter int SECTOR_BITS = 2,
    parameter int ROW_BITS    = 3,
    parameter int COL_BITS    = 2,
    parameter int PLAN        = 0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_walks,
    output int   o_checks
);

  localparam int PLAN_FULL = 0;
  localparam int PLAN_LFSR = 1;
  localparam int PLAN_EDGE = 2;
  localparam int SECTORS = 1 << SECTOR_BITS;
  localparam int BITS = ROW_BITS + COL_BITS;

  logic              load;
  logic        [5:0] first_sector;
  logic        [6:0] sector_count;
  logic              down;
  count_mode_e       count_mode;
  logic              column_fast;
  logic              sector_step;
  logic              advance;
  addr_t             addr;
  logic              valid;
  logic              last;

  zmb_address_gen #(
      .SECTOR_BITS(SECTOR_BITS),
      .ROW_BITS   (ROW_BITS),
      .COL_BITS   (COL_BITS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load        (load),
      .i_first_sector(first_sector),
      .i_sector_count(sector_count),
      .i_down        (down),
      .i_count_mode  (count_mode),
      .i_column_fast (column_fast),
      .i_sector_step (sector_step),
      .i_advance     (advance),
      .o_addr        (addr),
      .o_valid       (valid),
      .o_last        (last)
  );

  function automatic string describe(int first, int count, bit down_walk, int mode, bit fast,
                                     bit step);
    return $sformatf(
        "geometry %0d/%0d/%0d first %0d count %0d down %0d mode %0d column_fast %0d step %0d",
        SECTOR_BITS,
        ROW_BITS,
        COL_BITS,
        first,
        count,
        down_walk,
        mode,
        fast,
        step
    );
  endfunction

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  // Loads at a negedge, checks each address before stepping, and stalls a
  // random number of cycles with advance low when gap_percent is non-zero.
  task automatic run_walk(int first, int count, bit down_walk, int mode, bit fast, bit step,
                          int gap_percent, int stop_after = -1);
    addr_queue_t expected;
    string       name;
    name     = describe(first, count, down_walk, mode, fast, step);
    expected = walk(ROW_BITS, COL_BITS, first, count, down_walk, mode, fast, step);
    if (expected.size() == 0) fail({"model order is not a permutation: ", name});

    load         = 1'b1;
    advance      = ($urandom_range(1) == 1);
    first_sector = 6'(first);
    sector_count = 7'(count);
    down         = down_walk;
    count_mode   = count_mode_e'(mode);
    column_fast  = fast;
    sector_step  = step;
    @(negedge i_clk);
    load         = 1'b0;
    advance      = 1'b0;
    first_sector = 6'($urandom);
    sector_count = 7'($urandom);
    down         = 1'($urandom);
    count_mode   = count_mode_e'($urandom_range(2));

    foreach (expected[i]) begin
      if (stop_after == i) return;
      while (gap_percent != 0 && $urandom_range(
          99
      ) < gap_percent) begin
        @(negedge i_clk);
        if (!valid || addr !== expected[i]) fail({"address moved while stalled: ", name});
        o_checks++;
      end
      if (!valid) fail($sformatf("valid low at step %0d: %s", i, name));
      if (addr !== expected[i])
        fail($sformatf("step %0d address %h expected %h: %s", i, addr, expected[i], name));
      if (last !== (i == expected.size() - 1))
        fail($sformatf("step %0d last %0b: %s", i, last, name));
      o_checks += 3;
      advance = 1'b1;
      @(negedge i_clk);
      advance = 1'b0;
    end
    if (valid) fail({"valid after the final address: ", name});
    o_checks++;
    repeat ($urandom_range(
        2
    )) begin
      @(negedge i_clk);
      if (valid) fail({"walk restarted after its end: ", name});
      o_checks++;
    end
    o_walks = o_walks + 1;
  endtask

  task automatic run_all_modes(int first, int count, int gap_percent);
    for (int mode = 0; mode < 3; mode++) begin
      for (int direction = 0; direction < 2; direction++) begin
        for (int fast = 0; fast < 2; fast++) begin
          for (int step = 0; step < 2; step++) begin
            run_walk(first, count, 1'(direction), mode, 1'(fast), 1'(step), gap_percent);
          end
        end
      end
    end
  endtask

  initial begin
    o_done       = 1'b0;
    o_walks      = 0;
    o_checks     = 0;
    load         = 1'b0;
    advance      = 1'b0;
    first_sector = '0;
    sector_count = 7'd1;
    down         = 1'b0;
    count_mode   = COUNT_BINARY;
    column_fast  = 1'b0;
    sector_step  = 1'b0;
    @(posedge i_rst_n);
    @(negedge i_clk);
    if (valid) fail("valid after reset");
    o_checks++;

    case (PLAN)
      PLAN_FULL: begin
        for (int first = 0; first < SECTORS; first++) begin
          for (int count = 1; first + count <= SECTORS; count++) begin
            run_all_modes(first, count, 30);
          end
        end
        // A load in mid-walk restarts, also when advance is high with it
        run_walk(0, SECTORS, 1'b0, 2, 1'b0, 1'b0, 0, 5);
        run_walk(SECTORS - 1, 1, 1'b1, 2, 1'b1, 1'b0, 10);
        run_walk(0, SECTORS, 1'b1, 1, 1'b0, 1'b0, 0, 7);
        run_walk(0, 1, 1'b0, 0, 1'b0, 1'b0, 10);
      end
      PLAN_LFSR: begin
        for (int direction = 0; direction < 2; direction++) begin
          for (int fast = 0; fast < 2; fast++) begin
            run_walk(0, 1, 1'(direction), 2, 1'(fast), 1'b0, 0);
            run_walk(SECTORS - 2, 2, 1'(direction), 2, 1'(fast), 1'b0, 5);
          end
          run_walk(SECTORS - 1, 1, 1'(direction), 0, 1'b0, 1'b0, 0);
          run_walk(SECTORS - 1, 1, 1'(direction), 1, 1'b1, 1'b0, 0);
        end
      end
      default: begin
        for (int direction = 0; direction < 2; direction++) begin
          for (int mode = 0; mode < 3; mode++) begin
            run_walk(SECTORS - 2, 2, 1'(direction), mode, 1'(mode == 1), 1'b0, 0);
            run_walk(0, SECTORS, 1'(direction), mode, 1'b0, 1'b1, 20);
            run_walk(SECTORS - 1, 1, 1'(direction), mode, 1'b1, 1'b1, 20);
          end
        end
      end
    endcase
    o_done = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------
module tb_address_gen;

  localparam int LFSR_GEOMETRIES = 8;
  localparam int CHECKS = LFSR_GEOMETRIES + 4;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic              clk;
  logic              rst_n;
  logic [CHECKS-1:0] done;
  int                walks  [CHECKS];
  int                checks [CHECKS];
  int                cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Small geometry and the smallest offset field
  address_gen_check #(
      .SECTOR_BITS(2),
      .ROW_BITS   (3),
      .COL_BITS   (2),
      .PLAN       (0)
  ) u_small (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[0]),
      .o_walks (walks[0]),
      .o_checks(checks[0])
  );

  address_gen_check #(
      .SECTOR_BITS(1),
      .ROW_BITS   (1),
      .COL_BITS   (1),
      .PLAN       (0)
  ) u_two_bits (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[1]),
      .o_walks (walks[1]),
      .o_checks(checks[1])
  );

  // Largest offset field, in the default geometry
  address_gen_check #(
      .SECTOR_BITS(2),
      .ROW_BITS   (7),
      .COL_BITS   (4),
      .PLAN       (1)
  ) u_eleven_bits (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[2]),
      .o_walks (walks[2]),
      .o_checks(checks[2])
  );

  address_gen_check #(
      .SECTOR_BITS(6),
      .ROW_BITS   (7),
      .COL_BITS   (4),
      .PLAN       (2)
  ) u_default (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[3]),
      .o_walks (walks[3]),
      .o_checks(checks[3])
  );

  // LFSR period and reverse for n = 3 .. 10
  for (genvar n = 3; n <= 10; n++) begin : gen_lfsr
    address_gen_check #(
        .SECTOR_BITS(2),
        .ROW_BITS   ((n + 1) / 2),
        .COL_BITS   (n / 2),
        .PLAN       (1)
    ) u_check (
        .i_clk   (clk),
        .i_rst_n (rst_n),
        .o_done  (done[n+1]),
        .o_walks (walks[n+1]),
        .o_checks(checks[n+1])
    );
  end

  initial begin
    int total;
    int compared;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    // Sum the counts one edge after the last done, because a count and done
    // set in one time step reach this block in either order.
    @(posedge clk);
    total    = 0;
    compared = 0;
    foreach (walks[i]) total += walks[i];
    foreach (checks[i]) compared += checks[i];
    $display("address_gen: %0d walks checked", total);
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
