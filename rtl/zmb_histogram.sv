// =============================================================================
// zmb_histogram.sv: program pulse count histogram
// =============================================================================

module zmb_histogram
  import zmb_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_increment,
    input  pulse_count_t                      i_bin,
    input  logic                              i_clear,
    input  pulse_count_t                      i_read_bin,
    output logic         [HIST_COUNTER_W-1:0] o_read_count
);

  localparam logic [HIST_COUNTER_W-1:0] COUNT_MAX = '1;

  logic [HIST_BINS-1:0][HIST_COUNTER_W-1:0] bin_r;
  logic [HIST_BINS-1:0][HIST_COUNTER_W-1:0] bin_nxt;

  // ---------------------------------------------------------------------------
  // Bins
  // ---------------------------------------------------------------------------
  // The increment is formed from the bin flops as toggles under a prefix AND,
  // and the clear only selects at the end, so neither the clear nor the hit
  // ripples through a carry chain. A clear meeting an increment leaves the
  // incremented bin at one.
  logic [HIST_BINS-1:0][HIST_COUNTER_W-1:0] low_ones;
  logic [HIST_BINS-1:0]                     hit;

  for (genvar b = 0; b < HIST_BINS; b++) begin : g_bin
    assign hit[b] = i_increment && (i_bin == PULSE_COUNT_W'(b));
    assign low_ones[b][0] = 1'b1;

    for (genvar k = 1; k < HIST_COUNTER_W; k++) begin : g_low_ones
      assign low_ones[b][k] = &bin_r[b][k-1:0];
    end

    always_comb begin
      if (i_clear) begin
        bin_nxt[b] = HIST_COUNTER_W'(hit[b]);
      end else if (hit[b] && (bin_r[b] != COUNT_MAX)) begin
        bin_nxt[b] = bin_r[b] ^ low_ones[b];
      end else begin
        bin_nxt[b] = bin_r[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_r <= '0;
    end else begin
      bin_r <= bin_nxt;
    end
  end

  // A read returns the bin as it stands after this cycle, so a read that meets
  // the registered clear of the cycle before already sees the cleared bins
  assign o_read_count = bin_nxt[i_read_bin];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < HIST_BINS; b++) begin : g_bin_checks
    a_bin_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> bin_r[b] >= $past(
        bin_r[b]
    ))
    else $error("histogram bin decreased or wrapped without a clear");

    a_bin_single_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> bin_r[b] - $past(
        bin_r[b]
    ) <= HIST_COUNTER_W'(1))
    else $error("histogram bin stepped by more than one");
  end

endmodule
