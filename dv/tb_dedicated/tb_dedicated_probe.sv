// =============================================================================
// tb_dedicated_probe.sv: WIR lock checker bound into each wrapper
// =============================================================================

module tb_dedicated_probe
  import zmb_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_wir_write,
    input element_t  i_wir_data,
    input logic      o_wir_refused,
    input logic      i_reg_read,
    input reg_addr_t i_reg_addr,
    input reg_data_t o_reg_rdata,
    input logic      o_locked,
    input logic      o_finish
);

  element_t wir;
  bit       wir_known;
  bit       element_read;
  bit       read_locked;
  bit       finish_seen;

  initial begin
    wir_known    = 1'b0;
    element_read = 1'b0;
    read_locked  = 1'b0;
    finish_seen  = 1'b0;
  end

  always @(i_rst_n) tb_dedicated_pkg::wrapper_rst_live[INDEX] = i_rst_n;

  always @(posedge i_clk) begin
    tb_dedicated_pkg::wrapper_rst_n[INDEX]  <= i_rst_n;
    tb_dedicated_pkg::wrapper_locked[INDEX] <= o_locked && i_rst_n;
    if (o_finish && !finish_seen) tb_dedicated_pkg::finish_cycle[INDEX] <= tb_dedicated_pkg::cycle;
    finish_seen <= o_finish;

    // ELEMENT read returns the tracked WIR
    if (element_read && wir_known && o_reg_rdata !== reg_data_t'(wir)) begin
      tb_dedicated_pkg::probe_error(
          $sformatf("wrapper %0d: ELEMENT read %08h, WIR loaded %08h", INDEX, o_reg_rdata, wir));
    end
    if (element_read && read_locked) tb_dedicated_pkg::locked_element_reads++;
    element_read <= i_rst_n && i_reg_read && i_reg_addr == REG_ELEMENT;
    read_locked  <= o_locked;

    // WIR loads
    if (!i_rst_n) begin
      wir_known <= 1'b0;
    end else if (i_wir_write) begin
      if (o_locked && o_wir_refused !== 1'b1)
        tb_dedicated_pkg::probe_error($sformatf(
                                      "wrapper %0d: WIR load while locked not refused", INDEX));
      if (!o_locked && o_wir_refused !== 1'b0)
        tb_dedicated_pkg::probe_error($sformatf(
                                      "wrapper %0d: WIR load while unlocked refused", INDEX));
      if (!o_locked) begin
        wir       <= i_wir_data;
        wir_known <= 1'b1;
      end
    end
  end

endmodule
