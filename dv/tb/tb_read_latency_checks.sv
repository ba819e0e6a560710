// =============================================================================
// tb_read_latency_checks.sv: functional read latency bound at the AHB port
// =============================================================================

module tb_read_latency_checks
  import zmb_pkg::*;
#(
    parameter int N_MACROS    = 4,
    parameter int SECTOR_BITS = 6,
    parameter int ROW_BITS    = 7,
    parameter int COL_BITS    = 4,
    parameter int T_ACC       = 2,
    // Largest macro recovery for which the bound is specified
    parameter int T_HV        = 3
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_hsel,
    input logic [        31:0]       i_haddr,
    input logic [         1:0]       i_htrans,
    input logic                      i_hwrite,
    input logic                      i_hready,
    input logic                      o_hreadyout,
    input logic                      o_hresp,
    input logic [N_MACROS-1:0]       o_flash_prog,
    input logic [N_MACROS-1:0]       o_flash_erase,
    input logic [N_MACROS-1:0]       o_flash_suspend,
    input logic [N_MACROS-1:0]       i_flash_busy,
    input logic [N_MACROS-1:0]       i_locked,
    input logic [N_MACROS-1:0][63:0] i_spare_map,
    input logic                      i_aborting
);

  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int WORD_BITS = SECTOR_BITS + OFFSET_BITS;
  localparam int LATENCY_LIMIT = T_ACC + 1 + 4;

  // ---------------------------------------------------------------------------
  // Busy as the macro port specifies it
  // ---------------------------------------------------------------------------
  // Busy is regular in a cycle of a pulse, of a suspended erase being
  // lowered, or of the T_HV cycles after either. Reads that see any other busy
  // on their macro, a stuck busy for example, are not checked.
  bit [N_MACROS-1:0] parked;
  int                recovery[N_MACROS];
  bit [N_MACROS-1:0] regular;

  for (genvar m = 0; m < N_MACROS; m++) begin : gen_busy
    logic pulse;
    logic dropped;

    assign pulse = o_flash_prog[m] || (o_flash_erase[m] && !o_flash_suspend[m]);
    assign dropped = parked[m] && !o_flash_erase[m];
    assign regular[m] = !i_flash_busy[m] || pulse || dropped || recovery[m] != 0;

    always_ff @(posedge i_clk) begin
      parked[m] <= o_flash_erase[m] && o_flash_suspend[m];
      if (pulse) begin
        recovery[m] <= T_HV;
      end else if (dropped) begin
        recovery[m] <= T_HV - 1;
      end else if (recovery[m] != 0) begin
        recovery[m] <= recovery[m] - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Address phase
  // ---------------------------------------------------------------------------
  logic                       request;
  logic [                1:0] macro;
  logic [         ADDR_W-1:0] word;
  logic [MAX_SECTOR_BITS-1:0] sector;
  logic                       legal;
  logic [                1:0] macro_r;

  assign request = i_rst_n && i_hsel && i_htrans[1] && i_hready && !i_hwrite;
  assign macro = i_haddr[21:20];
  assign word = i_haddr[3+:ADDR_W];
  assign sector = MAX_SECTOR_BITS'(word >> OFFSET_BITS);
  assign legal   = 32'(macro) < N_MACROS && (word >> WORD_BITS) == '0 &&
                   !(i_locked[macro] && i_spare_map[macro][sector]);

  always_ff @(posedge i_clk) begin
    if (request) begin
      macro_r <= macro;
    end
  end

  // A read is checked while no abort is in progress and busy of its macro
  // stays regular, because an abort may lower a suspended erase under it
  logic undisturbed;

  assign undisturbed = i_rst_n && !i_aborting && regular[macro_r];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  a_read_within_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    request && legal && !i_aborting && regular[macro]
      ##1 (!o_hreadyout && undisturbed)[*LATENCY_LIMIT-1]
      |=> o_hreadyout || !undisturbed)
  else $error("functional read took more than L_idle + 4 cycles");

  a_read_okay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    request && legal && !i_aborting && regular[macro]
      ##1 (!o_hreadyout && undisturbed)[*0:$] ##1 (o_hreadyout && undisturbed)
      |-> !o_hresp)
  else $error("functional read to a served sector ended with ERROR");

endmodule
