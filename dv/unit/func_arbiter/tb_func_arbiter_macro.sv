// =============================================================================
// tb_func_arbiter_macro.sv: behavioral flash macro with protocol checks
// =============================================================================

module tb_func_arbiter_macro
  import zmb_pkg::*;
  import tb_func_arbiter_pkg::*;
#(
    parameter int MACRO = 0,
    parameter int T_ACC = 2,
    parameter int T_HV  = 2
) (
    input  logic       i_clk,
    input  logic       i_power_on_n,
    input  logic       i_rst_n,
    input  logic       i_stuck_busy,
    input  flash_req_t i_req,
    output flash_rsp_t o_rsp
);

  // ---------------------------------------------------------------------------
  // Access and recovery state
  // ---------------------------------------------------------------------------
  flash_req_t previous_r;
  logic       previous_busy_r;
  logic       in_access_r;
  int         access_position_r;
  addr_t      access_addr_r;
  margin_e    access_margin_r;
  int         recovery_r;
  data_t      junk_r;

  logic       pulse_now;
  logic       recovery_start;
  logic       start_now;
  logic       in_access_now;
  int         position_now;
  logic       busy_now;

  // Recovery follows a falling strobe, a parked erase lowered included, and a
  // rising suspend, from the cycle of the change
  assign pulse_now = i_req.prog | (i_req.erase & ~i_req.suspend);
  assign recovery_start = (previous_r.prog & ~i_req.prog) | (previous_r.erase & ~i_req.erase)
                        | (previous_r.erase & i_req.erase & i_req.suspend & ~previous_r.suspend);
  assign busy_now = i_stuck_busy | pulse_now | recovery_start | (recovery_r != 0);
  assign start_now = i_req.read
                   & (~previous_r.read | (in_access_r & access_position_r == T_ACC - 1));
  assign in_access_now = start_now | (i_req.read & in_access_r & access_position_r < T_ACC - 1);
  assign position_now = start_now ? 0 : access_position_r + 1;

  // Read data is valid only in the last cycle of an access and random otherwise
  always_comb begin
    o_rsp.busy  = busy_now;
    o_rsp.rdata = junk_r;
    if (in_access_now && position_now == T_ACC - 1) begin
      o_rsp.rdata = start_now ? word_content(MACRO, i_req.addr, i_req.margin) :
          word_content(MACRO, access_addr_r, access_margin_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol checks
  // ---------------------------------------------------------------------------
  task automatic protocol_error(string reason);
    $fatal(1, "TEST FAILED: macro %0d protocol: %s", MACRO, reason);
  endtask

  always @(posedge i_clk) begin
    if (i_power_on_n) begin
      if (i_rst_n && $isunknown(i_req)) begin
        protocol_error("unknown pin value out of reset");
      end
      if (start_now && previous_busy_r) begin
        protocol_error("read started while busy");
      end
      if (i_req.read && busy_now) begin
        protocol_error("read during a pulse or its recovery");
      end
      if (i_req.prog && i_req.erase && !i_req.suspend) begin
        protocol_error("program and erase pulses together");
      end
      if (in_access_r && access_position_r < T_ACC - 1 && i_req.read
          && (i_req.addr != access_addr_r || i_req.margin != access_margin_r)) begin
        protocol_error("address or margin changed during an access");
      end
      if (in_access_r && access_position_r < T_ACC - 1 && i_req.read
          && i_req.wdata != previous_r.wdata) begin
        protocol_error("write data changed during an access");
      end
      if (previous_busy_r && i_req.prog && !previous_r.prog) begin
        protocol_error("program raised while busy");
      end
      if (previous_busy_r && i_req.erase && !previous_r.erase) begin
        protocol_error("erase raised while busy");
      end
      if (previous_busy_r && previous_r.suspend && !i_req.suspend) begin
        protocol_error("suspend lowered while busy");
      end
      if (previous_busy_r && (i_req.addr != previous_r.addr || i_req.wdata != previous_r.wdata
          || i_req.margin != previous_r.margin)) begin
        protocol_error("address, data or margin changed while busy");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    junk_r <= data_t'({$urandom, $urandom, $urandom});
    if (!i_power_on_n) begin
      previous_r        <= '0;
      previous_busy_r   <= 1'b0;
      in_access_r       <= 1'b0;
      access_position_r <= 0;
      recovery_r        <= 0;
    end else begin
      previous_r      <= i_req;
      previous_busy_r <= busy_now;
      in_access_r     <= in_access_now;
      if (in_access_now) begin
        access_position_r <= position_now;
      end
      if (start_now) begin
        access_addr_r   <= i_req.addr;
        access_margin_r <= i_req.margin;
      end
      if (recovery_start) begin
        recovery_r <= T_HV - 1;
      end else if (recovery_r != 0) begin
        recovery_r <= recovery_r - 1;
      end
    end
  end

endmodule
