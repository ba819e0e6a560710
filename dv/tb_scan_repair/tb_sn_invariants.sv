// =============================================================================
// tb_sn_invariants.sv: port-level invariants of the scan network
// =============================================================================

module tb_sn_invariants #(
    parameter int N_CORES = 2
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_sn_rst_n,
    input logic               i_sn_valid,
    input logic               o_sn_error,
    input logic [N_CORES-1:0] o_core_scan_enable,
    input logic [N_CORES-1:0] o_core_shift,
    input logic [N_CORES-1:0] o_core_capture,
    input logic [N_CORES-1:0] o_core_update,
    input logic [N_CORES-1:0] i_takes_part,
    input logic [N_CORES-1:0] i_same_slot,
    input logic [N_CORES-1:0] i_new_config,
    input int                 i_frame_words     [N_CORES]
);

  int   failures = 0;
  int   paired_shifts = 0;
  logic resets_high;
  assign resets_high = i_rst_n && i_sn_rst_n;

  // ---------------------------------------------------------------------------
  // Words at each core node
  // ---------------------------------------------------------------------------
  // The bus is a delay line, so the input of the node of core i sees the top
  // input i + 2 cycles late. Bit k holds the top input of k + 1 cycles ago.
  // A new frame size or slot word restarts the count, since the words before
  // it were framed the old way
  logic [N_CORES:0] valid_late;
  int               words_since[N_CORES];
  logic             shifted    [N_CORES];

  always_ff @(posedge i_clk) begin
    if (!resets_high) begin
      valid_late <= '0;
      for (int i = 0; i < N_CORES; i++) begin
        words_since[i] <= 0;
        shifted[i]     <= 1'b0;
      end
    end else begin
      valid_late <= {valid_late[N_CORES-1:0], i_sn_valid};
      for (int i = 0; i < N_CORES; i++) begin
        if (i_same_slot[i] && o_core_shift[i]) paired_shifts <= paired_shifts + 1;
        if (i_new_config[i]) begin
          shifted[i] <= 1'b0;
        end else if (o_core_shift[i]) begin
          words_since[i] <= 0;
          shifted[i]     <= 1'b1;
        end else if (valid_late[i+1]) begin
          words_since[i] <= words_since[i] + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Network
  // ---------------------------------------------------------------------------
  property error_sticky;
    @(posedge i_clk) o_sn_error && resets_high |=> o_sn_error;
  endproperty
  assert property (error_sticky)
  else begin
    failures++;
    $error("o_sn_error fell without a reset");
  end

  property controls_low_in_reset;
    @(posedge i_clk) !resets_high |->
      (o_core_scan_enable == '0) && (o_core_shift == '0) && (o_core_capture == '0) &&
      (o_core_update == '0);
  endproperty
  assert property (controls_low_in_reset)
  else begin
    failures++;
    $error("chain control high while a reset is low");
  end

  // ---------------------------------------------------------------------------
  // Each core
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < N_CORES; i++) begin : g_core
    property shift_with_scan_enable;
      @(posedge i_clk) o_core_shift[i] |-> o_core_scan_enable[i];
    endproperty
    assert property (shift_with_scan_enable)
    else begin
      failures++;
      $error("core %0d shifts with scan enable low", i);
    end

    property capture_without_scan_enable;
      @(posedge i_clk) o_core_capture[i] |-> !o_core_scan_enable[i];
    endproperty
    assert property (capture_without_scan_enable)
    else begin
      failures++;
      $error("core %0d captures with scan enable high", i);
    end

    property capture_one_cycle;
      @(posedge i_clk) disable iff (!resets_high) o_core_capture[i] |=> !o_core_capture[i];
    endproperty
    assert property (capture_one_cycle)
    else begin
      failures++;
      $error("core %0d capture strobe longer than a cycle", i);
    end

    property update_one_cycle;
      @(posedge i_clk) disable iff (!resets_high) o_core_update[i] |=> !o_core_update[i];
    endproperty
    assert property (update_one_cycle)
    else begin
      failures++;
      $error("core %0d update strobe longer than a cycle", i);
    end

    // Never two shifts within one frame
    property one_shift_per_frame;
      @(posedge i_clk) disable iff (!resets_high)
        o_core_shift[i] && shifted[i] && i_takes_part[i] |-> words_since[i] >= i_frame_words[i] - 1;
    endproperty
    assert property (one_shift_per_frame)
    else begin
      failures++;
      $error("core %0d shifted twice within a frame", i);
    end

    // Nodes with the same slot word shift on the same word of the stream
    if (i + 1 < N_CORES) begin : g_next
      property next_follows;
        @(posedge i_clk) disable iff (!resets_high)
          i_same_slot[i] && o_core_shift[i] |=> o_core_shift[i+1];
      endproperty
      assert property (next_follows)
      else begin
        failures++;
        $error("core %0d shifted but core %0d did not follow", i, i + 1);
      end

      property next_led;
        @(posedge i_clk) disable iff (!resets_high) i_same_slot[i] && o_core_shift[i+1] |-> $past(
            o_core_shift[i]
        );
      endproperty
      assert property (next_led)
      else begin
        failures++;
        $error("core %0d shifted without core %0d before it", i + 1, i);
      end
    end
  end

endmodule
