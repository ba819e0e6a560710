// =============================================================================
// tb_repair_chain.sv: repair register chains against a reference model
// =============================================================================

module tb_repair_chain;

  // ---------------------------------------------------------------------------
  // Chains
  // ---------------------------------------------------------------------------
  // One chain of full-size registers as on the chip, and one of odd widths
  localparam int BITS = 27;
  localparam int REGS = 4;
  localparam int CHAIN_BITS = BITS * REGS;
  localparam int ODD_REGS = 3;
  localparam int ODD_WIDTHS[ODD_REGS] = '{5, 1, 3};
  localparam int MAX_BITS = BITS;
  localparam longint CYCLE_LIMIT = 100000;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  shift = 1'b0;
  logic                  shift_in = 1'b0;
  logic                  capture = 1'b0;
  logic                  update = 1'b0;
  logic                  clear = 1'b0;
  longint                cycle = 0;

  logic   [      REGS:0] full_link;
  logic   [    BITS-1:0] full_repair     [    REGS];
  logic   [  ODD_REGS:0] odd_link;
  logic   [MAX_BITS-1:0] odd_repair      [ODD_REGS];

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Bits enter at the last register and leave at register 0, the tail
  assign full_link[REGS]    = shift_in;
  assign odd_link[ODD_REGS] = shift_in;

  for (genvar index = 0; index < REGS; index++) begin : g_full
    zmb_repair_reg #(
        .BITS(BITS)
    ) u_reg (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_shift    (shift),
        .i_shift_in (full_link[index+1]),
        .o_shift_out(full_link[index]),
        .i_capture  (capture),
        .i_update   (update),
        .i_clear    (clear),
        .o_repair   (full_repair[index])
    );
  end

  for (genvar index = 0; index < ODD_REGS; index++) begin : g_odd
    logic [ODD_WIDTHS[index]-1:0] repair;

    zmb_repair_reg #(
        .BITS(ODD_WIDTHS[index])
    ) u_reg (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_shift    (shift),
        .i_shift_in (odd_link[index+1]),
        .o_shift_out(odd_link[index]),
        .i_capture  (capture),
        .i_update   (update),
        .i_clear    (clear),
        .o_repair   (repair)
    );

    assign odd_repair[index] = MAX_BITS'(repair);
  end

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  int checks = 0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  task automatic check_that(logic ok, string reason);
    checks++;
    if (ok !== 1'b1) fail(reason);
  endtask

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) fail("cycle watchdog");
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // A register is a shift stage and an update stage. Clear zeroes the shift
  // stage, else capture copies the update stage into it, else shift moves it
  // toward bit 0. Update copies the shift stage of before the edge.
  class chain_model;
    int width[];
    bit shift_stage[][];
    bit update_stage[][];

    function new(int widths[]);
      width = widths;
      shift_stage = new[widths.size()];
      update_stage = new[widths.size()];
      foreach (width[index]) begin
        shift_stage[index]  = new[width[index]];
        update_stage[index] = new[width[index]];
      end
      reset();
    endfunction

    function void reset();
      foreach (width[index]) begin
        for (int bit_index = 0; bit_index < width[index]; bit_index++) begin
          shift_stage[index][bit_index]  = 1'b0;
          update_stage[index][bit_index] = 1'b0;
        end
      end
    endfunction

    function void step(bit do_shift, bit bit_in, bit do_capture, bit do_update, bit do_clear);
      bit old_shift [][];
      bit old_update[][];
      old_shift  = new[width.size()];
      old_update = new[width.size()];
      foreach (width[index]) begin
        old_shift[index]  = shift_stage[index];
        old_update[index] = update_stage[index];
      end
      foreach (width[index]) begin
        bit enter = (index == width.size() - 1) ? bit_in : old_shift[index+1][0];
        for (int bit_index = 0; bit_index < width[index]; bit_index++) begin
          if (do_clear) shift_stage[index][bit_index] = 1'b0;
          else if (do_capture) shift_stage[index][bit_index] = old_update[index][bit_index];
          else if (do_shift)
            shift_stage[index][bit_index] = (bit_index == width[index] - 1) ? enter :
                old_shift[index][bit_index+1];
          if (do_update) update_stage[index][bit_index] = old_shift[index][bit_index];
        end
      end
    endfunction

    function bit tail();
      return shift_stage[0][0];
    endfunction

    function logic [MAX_BITS-1:0] pins(int index);
      logic [MAX_BITS-1:0] value = '0;
      for (int bit_index = 0; bit_index < width[index]; bit_index++)
      value[bit_index] = update_stage[index][bit_index];
      return value;
    endfunction
  endclass

  chain_model full_model;
  chain_model odd_model;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  typedef enum int {
    BURST_SHIFT,
    BURST_CAPTURE,
    BURST_UPDATE,
    BURST_CLEAR,
    BURST_MIXED,
    BURST_IDLE,
    BURST_RESET
  } burst_kind_e;

  class chain_burst;
    rand burst_kind_e kind;
    rand int unsigned cycles;

    constraint c_kind {
      kind dist {
        BURST_SHIFT   := 6,
        BURST_CAPTURE := 2,
        BURST_UPDATE  := 2,
        BURST_CLEAR   := 1,
        BURST_MIXED   := 4,
        BURST_IDLE    := 1,
        BURST_RESET   := 1
      };
    }
    constraint c_cycles {
      cycles inside {[1 : 2 * CHAIN_BITS]};
      (kind inside {BURST_CAPTURE, BURST_UPDATE, BURST_CLEAR, BURST_RESET}) ->
      cycles inside {[1 : 3]};
    }
  endclass

  // Controls of one cycle, set just after an edge and modelled at the next
  task automatic drive(bit do_shift, bit bit_in, bit do_capture, bit do_update, bit do_clear,
                       bit reset);
    shift    = do_shift;
    shift_in = bit_in;
    capture  = do_capture;
    update   = do_update;
    clear    = do_clear;
    rst_n    = !reset;
    @(negedge clk);
    check_pins();
    @(posedge clk);
    if (reset) begin
      full_model.reset();
      odd_model.reset();
    end else begin
      full_model.step(do_shift, bit_in, do_capture, do_update, do_clear);
      odd_model.step(do_shift, bit_in, do_capture, do_update, do_clear);
    end
    #1;
  endtask

  task automatic check_pins();
    check_that(full_link[0] === full_model.tail(), "tail of the full chain");
    check_that(odd_link[0] === odd_model.tail(), "tail of the odd chain");
    for (int index = 0; index < REGS; index++)
      check_that(full_repair[index] === full_model.pins(index), "repair pins of the full chain");
    for (int index = 0; index < ODD_REGS; index++)
      check_that(odd_repair[index] === odd_model.pins(index), "repair pins of the odd chain");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Image bit i lands in bit i mod BITS of register i / BITS
  task automatic test_image_load();
    bit image[CHAIN_BITS];
    foreach (image[index]) image[index] = 1'($urandom());
    drive(1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    for (int index = 0; index < CHAIN_BITS; index++)
      drive(1'b1, image[index], 1'b0, 1'b0, 1'b0, 1'b0);
    drive(1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
    drive(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    for (int index = 0; index < CHAIN_BITS; index++)
      check_that(full_repair[index/BITS][index%BITS] === image[index], "image bit out of place");

    // a capture and a full rotation give the image back, tail first
    drive(1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    for (int index = 0; index < CHAIN_BITS; index++) begin
      check_that(full_link[0] === image[index], $sformatf("unload bit %0d", index));
      drive(1'b1, full_link[0], 1'b0, 1'b0, 1'b0, 1'b0);
    end
  endtask

  task automatic test_random();
    chain_burst burst = new();
    for (int count = 0; count < 400; count++) begin
      if (!burst.randomize()) fail("randomize");
      for (int step = 0; step < int'(burst.cycles); step++) begin
        case (burst.kind)
          BURST_SHIFT: drive(1'b1, 1'($urandom()), 1'b0, 1'b0, 1'b0, 1'b0);
          BURST_CAPTURE: drive(1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
          BURST_UPDATE: drive(1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
          BURST_CLEAR: drive(1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
          BURST_IDLE: drive(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
          BURST_RESET:
          drive(1'($urandom()), 1'($urandom()), 1'($urandom()), 1'($urandom()), 1'($urandom()),
                1'b1);
          default: begin
            drive(1'($urandom_range(1)), 1'($urandom()), $urandom_range(3) == 0, $urandom_range(3
                  ) == 0, $urandom_range(7) == 0, 1'b0);
          end
        endcase
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string test_name;
    int    widths[];
    widths = new[REGS];
    foreach (widths[index]) widths[index] = BITS;
    full_model = new(widths);
    widths = new[ODD_REGS];
    foreach (widths[index]) widths[index] = ODD_WIDTHS[index];
    odd_model = new(widths);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;

    case (test_name)
      "image_load": test_image_load();
      "random":     test_random();
      default:      fail($sformatf("unknown test %s", test_name));
    endcase

    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
