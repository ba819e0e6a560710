// =============================================================================
// zmb_shared_formal.sv: read latency and busy watchdog on the shared top
// =============================================================================

module zmb_shared_formal
  import zmb_pkg::*;
#(
    parameter int N_MACROS       = 2,
    parameter int SECTOR_BITS    = 1,
    parameter int ROW_BITS       = 1,
    parameter int COL_BITS       = 1,
    parameter int T_ACC          = 2,
    parameter int T_HV           = 2,
    parameter int WATCHDOG_LIMIT = 8,
    parameter bit MACRO_TIMED    = 1'b1,
    parameter bit CHECK_LATENCY  = 1'b1,
    parameter bit CHECK_WATCHDOG = 1'b0,
    parameter int LATENCY_EXTRA  = 4,
    parameter bit ABORTS         = 1'b0
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_hsel,
    input logic         [        31:0]       i_haddr,
    input logic         [         1:0]       i_htrans,
    input logic                              i_hwrite,
    input logic         [N_MACROS-1:0][71:0] i_flash_rdata,
    input logic         [N_MACROS-1:0]       i_flash_busy,
    input logic                              i_op_valid,
    input queue_op_t                         i_op,
    input width_t                            i_prog_width,
    input width_t                            i_soft_width,
    input width_t                            i_erase_width,
    input width_t                            i_erase_prescale,
    input pulse_count_t                      i_prog_max,
    input pulse_count_t                      i_erase_max,
    input pulse_count_t                      i_soft_max,
    input logic                              i_halt_mode,
    input logic                              i_start,
    input logic                              i_abort,
    input logic                              i_diag_busy,
    input logic                              i_halted,
    input logic                              i_locked,
    input macro_t                            i_macro,
    input logic         [N_MACROS-1:0][63:0] i_spare_map
);

  localparam int L_IDLE = T_ACC + 1;
  localparam int LATENCY_LIMIT = L_IDLE + LATENCY_EXTRA;
  localparam int COUNT_W = $clog2(WATCHDOG_LIMIT + T_ACC + 8);
  localparam int HV_W = $clog2(T_HV + 1);

  // ---------------------------------------------------------------------------
  // Shared top, single AHB slave
  // ---------------------------------------------------------------------------
  logic                      hreadyout;
  logic                      hresp;
  logic [        63:0]       hrdata;
  logic [         7:0]       hrdata_check;
  logic [N_MACROS-1:0][16:0] flash_addr;
  logic [N_MACROS-1:0][71:0] flash_wdata;
  logic [N_MACROS-1:0]       flash_read;
  logic [N_MACROS-1:0][ 1:0] flash_margin;
  logic [N_MACROS-1:0]       flash_prog;
  logic [N_MACROS-1:0]       flash_erase;
  logic [N_MACROS-1:0]       flash_erase_mass;
  logic [N_MACROS-1:0]       flash_suspend;
  logic [        31:0]       prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
  logic [N_MACROS-1:0]       busy;

  zmb_shared_top #(
      .N_MACROS      (N_MACROS),
      .SECTOR_BITS   (SECTOR_BITS),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .T_ACC         (T_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_top (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (1'b0),
      .i_penable         (1'b0),
      .i_pwrite          (1'b0),
      .i_paddr           (12'd0),
      .i_pwdata          (32'd0),
      .i_pstrb           (4'd0),
      .i_pprot           (3'd0),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_irq             (irq),
      .i_hsel            (i_hsel),
      .i_haddr           (i_haddr),
      .i_htrans          (i_htrans),
      .i_hwrite          (i_hwrite),
      .i_hsize           (3'd3),
      .i_hburst          (3'd0),
      .i_hprot           (4'd0),
      .i_hwdata          (64'd0),
      .i_hready          (hreadyout),
      .o_hreadyout       (hreadyout),
      .o_hresp           (hresp),
      .o_hrdata          (hrdata),
      .o_hrdata_check    (hrdata_check),
      .o_flash_addr      (flash_addr),
      .o_flash_wdata     (flash_wdata),
      .o_flash_read      (flash_read),
      .o_flash_margin    (flash_margin),
      .o_flash_prog      (flash_prog),
      .o_flash_erase     (flash_erase),
      .o_flash_erase_mass(flash_erase_mass),
      .o_flash_suspend   (flash_suspend),
      .i_flash_rdata     (i_flash_rdata),
      .i_flash_busy      (busy)
  );

  // ---------------------------------------------------------------------------
  // Reset at the first cycle
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign check = started_r && i_rst_n;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // ---------------------------------------------------------------------------
  // Macro busy
  // ---------------------------------------------------------------------------
  // A timed macro is busy in every cycle of a pulse and in the T_HV cycles
  // after it, or after a suspended erase is lowered, and never otherwise.
  // An untimed macro may raise or hold busy at any time.
  logic [N_MACROS-1:0]           pulse;
  logic [N_MACROS-1:0]           erase_dropped;
  logic [N_MACROS-1:0]           past_parked_r = '0;
  logic [N_MACROS-1:0][HV_W-1:0] recovery_r = '0;

  for (genvar m = 0; m < N_MACROS; m++) begin : gen_macro
    assign pulse[m]         = flash_prog[m] || (flash_erase[m] && !flash_suspend[m]);
    assign erase_dropped[m] = past_parked_r[m] && !flash_erase[m];

    always_ff @(posedge i_clk) begin
      past_parked_r[m] <= flash_erase[m] && flash_suspend[m];
      if (pulse[m]) begin
        recovery_r[m] <= HV_W'(T_HV);
      end else if (erase_dropped[m]) begin
        recovery_r[m] <= HV_W'(T_HV - 1);
      end else if (recovery_r[m] != '0) begin
        recovery_r[m] <= recovery_r[m] - 1'b1;
      end
    end

    assign busy[m] = MACRO_TIMED ? (pulse[m] || erase_dropped[m] || recovery_r[m] != '0) :
                                   i_flash_busy[m];
  end

  // ---------------------------------------------------------------------------
  // Wrapper behaviour seen by the sequencer and the routing
  // ---------------------------------------------------------------------------
  // An element starts only with the sequencer out of an element, runs under
  // the lock, and the configuration and macro index change only unlocked.
  logic                            past_locked_r;
  macro_t                          past_macro_r;
  logic                            past_halt_mode_r;
  width_t [3:0]                    past_widths_r;
  logic   [2:0][PULSE_COUNT_W-1:0] past_max_r;

  always_ff @(posedge i_clk) begin
    past_locked_r    <= i_locked;
    past_macro_r     <= i_macro;
    past_halt_mode_r <= i_halt_mode;
    past_widths_r    <= {i_prog_width, i_soft_width, i_erase_width, i_erase_prescale};
    past_max_r       <= {i_prog_max, i_erase_max, i_soft_max};
  end

  assume property (@(posedge i_clk) !i_start || !u_top.u_wrapper.u_sequencer.element_r);

  assume property (@(posedge i_clk) !u_top.u_wrapper.u_sequencer.element_r || i_locked);

  assume property (@(posedge i_clk)
    !started_r || !past_locked_r ||
      (i_macro == past_macro_r && i_halt_mode == past_halt_mode_r &&
       {i_prog_width, i_soft_width, i_erase_width, i_erase_prescale} == past_widths_r &&
       {i_prog_max, i_erase_max, i_soft_max} == past_max_r));

  // ---------------------------------------------------------------------------
  // Functional read tracking
  // ---------------------------------------------------------------------------
  // data_r marks a data phase of an accepted read, and data_cycles_r counts
  // its cycles. waiting_r marks one whose macro access has not started.
  logic               read_accept;
  logic               read_start;
  logic               data_r;
  logic               waiting_r;
  logic [COUNT_W-1:0] data_cycles_r;
  logic [COUNT_W-1:0] run_cycles_r;

  assign read_accept = u_top.u_func_arbiter.read_accept;
  assign read_start  = u_top.u_func_arbiter.read_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !started_r) begin
      data_r        <= 1'b0;
      waiting_r     <= 1'b0;
      data_cycles_r <= '0;
      run_cycles_r  <= '0;
    end else if (read_accept) begin
      data_r        <= 1'b1;
      waiting_r     <= !read_start;
      data_cycles_r <= COUNT_W'(1);
      run_cycles_r  <= COUNT_W'(read_start);
    end else if (data_r && !hreadyout) begin
      waiting_r     <= waiting_r && !read_start;
      data_cycles_r <= data_cycles_r + 1'b1;
      run_cycles_r  <= (waiting_r && !read_start) ? '0 : run_cycles_r + 1'b1;
    end else begin
      data_r    <= 1'b0;
      waiting_r <= 1'b0;
    end
  end

  // Reads that meet an abort are left out unless ABORTS is set
  if (!ABORTS) begin : gen_no_abort
    assume property (@(posedge i_clk)
      !u_top.u_wrapper.u_sequencer.aborting || !(read_accept || data_r));
  end

  if (CHECK_LATENCY) begin : gen_latency
    // -------------------------------------------------------------------------
    // Read latency bound
    // -------------------------------------------------------------------------
    read_within_bound :
    assert property (@(posedge i_clk)
      !check || !data_r || hreadyout || data_cycles_r < COUNT_W'(LATENCY_LIMIT));

    read_completes_okay :
    assert property (@(posedge i_clk) !check || !data_r || !hreadyout || !hresp);
  end

  if (CHECK_WATCHDOG) begin : gen_watchdog
    // -------------------------------------------------------------------------
    // Functional read watchdog
    // -------------------------------------------------------------------------
    // A read that has not started by the cycle WATCHDOG_LIMIT after its
    // address phase gets the two ERROR cycles from there. A started read
    // ends with OKAY T_ACC + 1 cycles after its start.
    read_wait_quiet :
    assert property (@(posedge i_clk)
      !check || !waiting_r || data_cycles_r >= COUNT_W'(WATCHDOG_LIMIT) ||
        (!hreadyout && !hresp));

    read_wait_expires :
    assert property (@(posedge i_clk)
      !check || !waiting_r || data_cycles_r != COUNT_W'(WATCHDOG_LIMIT) ||
        (!hreadyout && hresp && !read_start));

    read_wait_ends :
    assert property (@(posedge i_clk)
      !check || !waiting_r || data_cycles_r != COUNT_W'(WATCHDOG_LIMIT + 1) || (hreadyout && hresp));

    read_wait_bounded :
    assert property (@(posedge i_clk)
      !check || !waiting_r || data_cycles_r <= COUNT_W'(WATCHDOG_LIMIT + 1));

    read_runs_to_okay :
    assert property (@(posedge i_clk)
      !check || !data_r || waiting_r ||
        (run_cycles_r <= COUNT_W'(T_ACC) ? (!hreadyout && !hresp) :
                                            (run_cycles_r == COUNT_W'(T_ACC + 1) &&
                                             hreadyout && !hresp)));

    // -------------------------------------------------------------------------
    // Sequencer watchdog
    // -------------------------------------------------------------------------
    // A test access waits in S_WAIT while the channel is not yielded and no
    // preempt or abort is registered, and an abort waits in S_ABORT. stall
    // counts the busy cycles before this one in the same wait.
    localparam logic [2:0] STATE_WAIT = 3'd1;
    localparam logic [2:0] STATE_ABORT = 3'd6;

    logic    [        2:0] state;
    logic    [        2:0] stall_state_r;
    logic    [COUNT_W-1:0] stall_r;
    logic    [COUNT_W-1:0] stall;
    logic                  waits;
    logic                  stalled;
    logic                  expiry;
    logic                  past_expiry_r;
    logic                  past_past_expiry_r;
    result_t               result;
    logic                  result_valid;

    assign state = u_top.u_wrapper.u_sequencer.state_r;
    assign waits = (state == STATE_WAIT && !u_top.u_wrapper.u_sequencer.yield_r &&
                    !u_top.u_wrapper.u_sequencer.preempt_r &&
                    !u_top.u_wrapper.u_sequencer.aborting) || state == STATE_ABORT;
    assign stalled = waits && u_top.test_response.busy;
    assign stall = (waits && state == stall_state_r) ? stall_r : '0;
    assign expiry = stalled && stall == COUNT_W'(WATCHDOG_LIMIT - 1);
    assign result = u_top.u_wrapper.u_sequencer.o_result;
    assign result_valid = u_top.u_wrapper.u_sequencer.o_result_valid;

    always_ff @(posedge i_clk) begin
      stall_state_r <= state;
      if (!i_rst_n || !started_r) begin
        stall_r            <= '0;
        past_expiry_r      <= 1'b0;
        past_past_expiry_r <= 1'b0;
      end else begin
        past_expiry_r      <= expiry;
        past_past_expiry_r <= past_expiry_r;
        stall_r            <= stall + COUNT_W'(stalled);
      end
    end

    test_wait_bounded :
    assert property (@(posedge i_clk) !check || stall < COUNT_W'(WATCHDOG_LIMIT));

    test_timeout_record :
    assert property (@(posedge i_clk)
      !check || !past_expiry_r ||
        (result_valid && result.kind == RES_TIMEOUT && result.fail &&
         !u_top.test_flash.read && !u_top.test_flash.prog && !u_top.test_flash.erase));

    test_timeout_ends_command :
    assert property (@(posedge i_clk)
      !check || !past_past_expiry_r ||
        (result_valid && result.kind == RES_END && result.end_code == END_TIMEOUT &&
         !u_top.u_wrapper.u_sequencer.element_r));

    test_timeout_not_early :
    assert property (@(posedge i_clk)
      !check || !result_valid || result.kind != RES_TIMEOUT || past_expiry_r);
  end

endmodule
