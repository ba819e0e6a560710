// =============================================================================
// zmb_func_arbiter_formal.sv: functional port grant and pin proofs
// =============================================================================

module zmb_func_arbiter_formal
  import zmb_pkg::*;
#(
    parameter int N_MACROS       = 2,
    parameter int SECTOR_BITS    = 1,
    parameter int ROW_BITS       = 1,
    parameter int COL_BITS       = 1,
    parameter int T_ACC          = 2,
    parameter int WATCHDOG_LIMIT = 4
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_hsel,
    input logic       [        31:0]       i_haddr,
    input logic       [         1:0]       i_htrans,
    input logic                            i_hwrite,
    input flash_req_t [N_MACROS-1:0]       i_test_flash,
    input logic       [N_MACROS-1:0]       i_yield,
    input logic       [N_MACROS-1:0]       i_locked,
    input logic       [N_MACROS-1:0][63:0] i_spare_map,
    input flash_rsp_t [N_MACROS-1:0]       i_flash
);

  logic                      hreadyout;
  logic                      hresp;
  logic       [        63:0] hrdata;
  logic       [         7:0] hrdata_check;
  logic       [N_MACROS-1:0] preempt;
  flash_req_t [N_MACROS-1:0] flash;

  // Single slave on the bus, so HREADY is its own HREADYOUT
  zmb_func_arbiter #(
      .N_MACROS      (N_MACROS),
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hsel        (i_hsel),
      .i_haddr       (i_haddr),
      .i_htrans      (i_htrans),
      .i_hwrite      (i_hwrite),
      .i_hsize       (3'd3),
      .i_hburst      (3'd0),
      .i_hprot       (4'd0),
      .i_hwdata      (64'd0),
      .i_hready      (hreadyout),
      .o_hreadyout   (hreadyout),
      .o_hresp       (hresp),
      .o_hrdata      (hrdata),
      .o_hrdata_check(hrdata_check),
      .i_test_flash  (i_test_flash),
      .i_yield       (i_yield),
      .o_preempt     (preempt),
      .i_locked      (i_locked),
      .i_spare_map   (i_spare_map),
      .o_flash       (flash),
      .i_flash       (i_flash)
  );

  // ---------------------------------------------------------------------------
  // Reset at the first cycle
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;
  logic past_reset_r;
  logic check;

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    past_reset_r <= !i_rst_n;
  end

  assign check = started_r && i_rst_n && !past_reset_r;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic       [N_MACROS-1:0] past_preempt_r;
  logic       [N_MACROS-1:0] past_yield_r;
  logic       [N_MACROS-1:0] past_busy_r;
  logic       [N_MACROS-1:0] past_read_r;
  logic                      past_capture_r;
  flash_req_t [N_MACROS-1:0] past_flash_r;
  flash_req_t [N_MACROS-1:0] past_test_flash_r;

  always_ff @(posedge i_clk) begin
    past_preempt_r    <= preempt;
    past_yield_r      <= i_yield;
    past_read_r       <= u_dut.read_r;
    past_capture_r    <= u_dut.capture;
    past_flash_r      <= flash;
    past_test_flash_r <= i_test_flash;
    for (int m = 0; m < N_MACROS; m++) begin
      past_busy_r[m] <= i_flash[m].busy;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The test channel keeps a granted macro under preempt, applies nothing
  // while it yields, and holds its own address and margin while it yields or
  // busy was high, as the sequencer does. Busy is low at power-up, high in
  // every cycle of a pulse, and only stays high after one.
  logic [N_MACROS-1:0] pulse;

  for (genvar m = 0; m < N_MACROS; m++) begin : gen_pulse
    assign pulse[m] = flash[m].prog || (flash[m].erase && !flash[m].suspend);
  end

  for (genvar m = 0; m < N_MACROS; m++) begin : gen_environment
    assume property (@(posedge i_clk)
      !i_yield[m] ||
        (!i_test_flash[m].read && !i_test_flash[m].prog &&
         (!i_test_flash[m].erase || i_test_flash[m].suspend)));

    assume property (@(posedge i_clk) started_r || !i_flash[m].busy);

    assume property (@(posedge i_clk) !pulse[m] || i_flash[m].busy);

    assume property (@(posedge i_clk) !started_r || !i_flash[m].busy || pulse[m] || past_busy_r[m]);

    assume property (@(posedge i_clk)
      !started_r || past_reset_r || !past_preempt_r[m] || !past_yield_r[m] || i_yield[m]);

    assume property (@(posedge i_clk)
      !started_r || !(past_busy_r[m] || (i_yield[m] && !past_reset_r)) ||
        (i_test_flash[m].addr == past_test_flash_r[m].addr &&
         i_test_flash[m].margin == past_test_flash_r[m].margin));
  end

  // ---------------------------------------------------------------------------
  // Grant properties
  // ---------------------------------------------------------------------------
  // A new access begins where the arbiter's read rises, or stays high past
  // the capture of the access before.
  logic [N_MACROS-1:0] read_begins;
  logic [N_MACROS-1:0] read_owned;

  for (genvar m = 0; m < N_MACROS; m++) begin : gen_grant
    assign read_begins[m] = u_dut.read_r[m] && (!past_read_r[m] || past_capture_r);
    assign read_owned[m]  = i_yield[m] && flash[m].read;

    read_after_grant :
    assert property (@(posedge i_clk)
      !check || !read_begins[m] ||
        (past_preempt_r[m] && past_yield_r[m] && !past_busy_r[m]));

    read_only_when_yielded :
    assert property (@(posedge i_clk) !check || !u_dut.read_r[m] || (i_yield[m] && preempt[m]));

    pins_stable_after_busy :
    assert property (@(posedge i_clk)
      !started_r || !past_busy_r[m] ||
        (flash[m].addr == past_flash_r[m].addr && flash[m].margin == past_flash_r[m].margin));

    pins_stable_in_access :
    assert property (@(posedge i_clk)
      !check || !past_read_r[m] || past_capture_r || !read_owned[m] ||
        (flash[m].addr == past_flash_r[m].addr && flash[m].margin == past_flash_r[m].margin));
  end

  function automatic logic at_most_one(logic [N_MACROS-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  grant_exclusive :
  assert property (@(posedge i_clk) !check || (at_most_one(preempt) && at_most_one(u_dut.read_r)));

  read_pins_exclusive :
  assert property (@(posedge i_clk) !check || at_most_one(read_owned));

endmodule
