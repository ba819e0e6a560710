// =============================================================================
// zmb_tb_if.sv: testbench bus and macro pin interfaces
// =============================================================================

// -----------------------------------------------------------------------------
// APB4 bus
// -----------------------------------------------------------------------------
interface zmb_apb_if (
    input logic        clk,
    input logic        rst_n,
    input int unsigned cycle
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
endinterface

// -----------------------------------------------------------------------------
// AHB-Lite functional port
// -----------------------------------------------------------------------------
interface zmb_ahb_if (
    input logic        clk,
    input logic        rst_n,
    input int unsigned cycle
);
  logic        hsel;
  logic [31:0] haddr;
  logic [ 1:0] htrans;
  logic        hwrite;
  logic [ 2:0] hsize;
  logic [ 2:0] hburst;
  logic [ 3:0] hprot;
  logic [63:0] hwdata;
  logic        hready;
  logic        hreadyout;
  logic        hresp;
  logic [63:0] hrdata;
  logic [ 7:0] hrdata_check;
endinterface

// -----------------------------------------------------------------------------
// Flash macro pins, one per macro
// -----------------------------------------------------------------------------
interface zmb_flash_if (
    input logic        clk,
    input logic        rst_n,
    input int unsigned cycle
);
  logic [16:0] addr;
  logic [71:0] wdata;
  logic        read;
  logic [ 1:0] margin;
  logic        prog;
  logic        erase;
  logic        erase_mass;
  logic        suspend;
  logic [71:0] rdata;
  logic        busy;
endinterface
