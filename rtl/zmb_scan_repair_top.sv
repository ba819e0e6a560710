// =============================================================================
// zmb_scan_repair_top.sv: scan network and fuse-based SRAM repair
// =============================================================================

module zmb_scan_repair_top
  import zmb_sn_pkg::*;
  import zmb_repair_pkg::*;
#(
    parameter int BUS_WIDTH        = 16,
    parameter int N_CORES          = 4,
    parameter int MAX_CHAINS       = 16,
    parameter int N_SRAMS          = 32,
    parameter int SRAM_REPAIR_BITS = 27,
    parameter int FUSE_BITS        = 2048,
    parameter int T_FUSE_ACC       = 4,
    parameter int WATCHDOG_LIMIT   = 1024
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_sn_rst_n,
    input  logic                                      i_sn_valid,
    input  logic [BUS_WIDTH-1:0]                      i_sn_data,
    output logic                                      o_sn_valid,
    output logic [BUS_WIDTH-1:0]                      o_sn_data,
    output logic                                      o_sn_error,
    output logic [N_CORES-1:0]                        o_core_scan_enable,
    output logic [N_CORES-1:0]                        o_core_shift,
    output logic [N_CORES-1:0]                        o_core_capture,
    output logic [N_CORES-1:0]                        o_core_update,
    output logic [N_CORES-1:0][MAX_CHAINS-1:0]        o_core_scan_in,
    input  logic [N_CORES-1:0][MAX_CHAINS-1:0]        i_core_scan_out,
    output logic [N_SRAMS-1:0][SRAM_REPAIR_BITS-1:0]  o_sram_repair,
    output fuse_addr_t                                o_fuse_addr,
    output logic                                      o_fuse_read,
    output logic                                      o_fuse_margin,
    input  fuse_word_t                                i_fuse_rdata,
    output logic                                      o_fuse_prog_en,
    output logic                                      o_fuse_pulse,
    input  logic                                      i_fuse_busy,
    output logic                                      o_repair_valid,
    output logic                                      o_repair_error
);

  localparam int CHAIN_BITS = N_SRAMS * SRAM_REPAIR_BITS;
  localparam int N_NODES    = N_CORES + 2;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (BUS_WIDTH != 8 && BUS_WIDTH != 16 && BUS_WIDTH != 32) begin : gen_bus_width_check
    $error("zmb_scan_repair_top: BUS_WIDTH must be 8, 16 or 32, got %0d", BUS_WIDTH);
  end

  if (N_CORES < 1 || N_CORES > 61) begin : gen_cores_check
    $error("zmb_scan_repair_top: N_CORES must be 1 to 61, got %0d", N_CORES);
  end

  if (MAX_CHAINS < 1 || MAX_CHAINS > 32) begin : gen_chains_check
    $error("zmb_scan_repair_top: MAX_CHAINS must be 1 to 32, got %0d", MAX_CHAINS);
  end

  if (FUSE_BITS < 64 || FUSE_BITS > 65535) begin : gen_fuses_check
    $error("zmb_scan_repair_top: FUSE_BITS must be 64 to 65535, got %0d", FUSE_BITS);
  end

  if (CHAIN_BITS < 1 || CHAIN_BITS > 65535) begin : gen_chain_bits_check
    $error("zmb_scan_repair_top: the repair chain must be 1 to 65535 bits, got %0d", CHAIN_BITS);
  end

  if (T_FUSE_ACC < 1 || T_FUSE_ACC > 8) begin : gen_fuse_access_check
    $error("zmb_scan_repair_top: T_FUSE_ACC must be 1 to 8 cycles, got %0d", T_FUSE_ACC);
  end

  // ---------------------------------------------------------------------------
  // Network
  // ---------------------------------------------------------------------------
  // Both resets clear the nodes
  logic                               node_rst_n;
  logic [N_NODES:0]                   bus_valid;
  logic [N_NODES:0][BUS_WIDTH-1:0]    bus_data;
  logic [N_NODES:0]                   bus_error;

  assign node_rst_n   = i_rst_n & i_sn_rst_n;
  assign bus_valid[0] = i_sn_valid;
  assign bus_data[0]  = i_sn_data;
  assign bus_error[0] = 1'b0;

  // Register node of the repair controller
  logic             reg_write;
  logic             reg_read;
  instrument_addr_t reg_addr;
  word_t            reg_wdata;
  word_t            reg_rdata;
  logic             reg_hit;

  zmb_sn_reg_node #(
      .BUS_WIDTH   (BUS_WIDTH),
      .NODE_ADDRESS(0)
  ) u_reg_node (
      .i_clk      (i_clk),
      .i_rst_n    (node_rst_n),
      .i_sn_valid (bus_valid[0]),
      .i_sn_data  (bus_data[0]),
      .i_sn_error (bus_error[0]),
      .o_sn_valid (bus_valid[1]),
      .o_sn_data  (bus_data[1]),
      .o_sn_error (bus_error[1]),
      .o_reg_write(reg_write),
      .o_reg_read (reg_read),
      .o_reg_addr (reg_addr),
      .o_reg_wdata(reg_wdata),
      .i_reg_rdata(reg_rdata),
      .i_reg_hit  (reg_hit)
  );

  // Repair chain node
  logic node_scan_enable;
  logic node_shift;
  logic node_capture;
  logic node_update;
  logic node_scan_in;
  logic node_scan_out;

  zmb_sn_scan_node #(
      .BUS_WIDTH   (BUS_WIDTH),
      .NODE_ADDRESS(1),
      .MAX_CHAINS  (1)
  ) u_chain_node (
      .i_clk        (i_clk),
      .i_rst_n      (node_rst_n),
      .i_sn_valid   (bus_valid[1]),
      .i_sn_data    (bus_data[1]),
      .i_sn_error   (bus_error[1]),
      .o_sn_valid   (bus_valid[2]),
      .o_sn_data    (bus_data[2]),
      .o_sn_error   (bus_error[2]),
      .o_scan_enable(node_scan_enable),
      .o_shift      (node_shift),
      .o_capture    (node_capture),
      .o_update     (node_update),
      .o_scan_in    (node_scan_in),
      .i_scan_out   (node_scan_out)
  );

  // Core nodes
  for (genvar core = 0; core < N_CORES; core++) begin : gen_core
    zmb_sn_scan_node #(
        .BUS_WIDTH   (BUS_WIDTH),
        .NODE_ADDRESS(core + 2),
        .MAX_CHAINS  (MAX_CHAINS)
    ) u_core_node (
        .i_clk        (i_clk),
        .i_rst_n      (node_rst_n),
        .i_sn_valid   (bus_valid[core+2]),
        .i_sn_data    (bus_data[core+2]),
        .i_sn_error   (bus_error[core+2]),
        .o_sn_valid   (bus_valid[core+3]),
        .o_sn_data    (bus_data[core+3]),
        .o_sn_error   (bus_error[core+3]),
        .o_scan_enable(o_core_scan_enable[core]),
        .o_shift      (o_core_shift[core]),
        .o_capture    (o_core_capture[core]),
        .o_update     (o_core_update[core]),
        .o_scan_in    (o_core_scan_in[core]),
        .i_scan_out   (i_core_scan_out[core])
    );
  end

  assign o_sn_valid = bus_valid[N_NODES];
  assign o_sn_data  = bus_data[N_NODES];
  assign o_sn_error = bus_error[N_NODES];

  // ---------------------------------------------------------------------------
  // Repair controller and fuse port
  // ---------------------------------------------------------------------------
  logic       chain_shift;
  logic       chain_in;
  logic       chain_out;
  logic       chain_capture;
  logic       chain_update;
  logic       chain_clear;
  logic       fuse_req_valid;
  logic       fuse_req_ready;
  fuse_op_e   fuse_req_op;
  fuse_addr_t fuse_req_addr;
  logic       fuse_req_margin;
  logic       fuse_done;
  fuse_word_t fuse_rdata;
  logic       fuse_timeout;
  width_t     pulse_width;
  width_t     prog_setup;
  width_t     prog_hold;
  logic       prog_on;

  zmb_repair_ctrl #(
      .CHAIN_BITS(CHAIN_BITS),
      .FUSE_BITS (FUSE_BITS)
  ) u_repair_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reg_write    (reg_write),
      .i_reg_read     (reg_read),
      .i_reg_addr     (reg_addr),
      .i_reg_wdata    (reg_wdata),
      .o_reg_rdata    (reg_rdata),
      .o_reg_hit      (reg_hit),
      .i_node_shift   (node_shift),
      .i_node_scan_in (node_scan_in),
      .o_node_scan_out(node_scan_out),
      .i_node_capture (node_capture),
      .i_node_update  (node_update),
      .o_chain_shift  (chain_shift),
      .o_chain_in     (chain_in),
      .i_chain_out    (chain_out),
      .o_chain_capture(chain_capture),
      .o_chain_update (chain_update),
      .o_chain_clear  (chain_clear),
      .o_req_valid    (fuse_req_valid),
      .i_req_ready    (fuse_req_ready),
      .o_req_op       (fuse_req_op),
      .o_req_addr     (fuse_req_addr),
      .o_req_margin   (fuse_req_margin),
      .i_done         (fuse_done),
      .i_rdata        (fuse_rdata),
      .i_timeout      (fuse_timeout),
      .o_pulse_width  (pulse_width),
      .o_prog_setup   (prog_setup),
      .o_prog_hold    (prog_hold),
      .i_prog_on      (prog_on),
      .o_repair_valid (o_repair_valid),
      .o_repair_error (o_repair_error)
  );

  zmb_fuse_sequencer #(
      .FUSE_BITS     (FUSE_BITS),
      .T_FUSE_ACC    (T_FUSE_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_fuse_sequencer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (fuse_req_valid),
      .o_req_ready   (fuse_req_ready),
      .i_req_op      (fuse_req_op),
      .i_req_addr    (fuse_req_addr),
      .i_req_margin  (fuse_req_margin),
      .o_done        (fuse_done),
      .o_rdata       (fuse_rdata),
      .o_timeout     (fuse_timeout),
      .i_pulse_width (pulse_width),
      .i_prog_setup  (prog_setup),
      .i_prog_hold   (prog_hold),
      .o_prog_on     (prog_on),
      .o_fuse_addr   (o_fuse_addr),
      .o_fuse_read   (o_fuse_read),
      .o_fuse_margin (o_fuse_margin),
      .i_fuse_rdata  (i_fuse_rdata),
      .o_fuse_prog_en(o_fuse_prog_en),
      .o_fuse_pulse  (o_fuse_pulse),
      .i_fuse_busy   (i_fuse_busy)
  );

  // ---------------------------------------------------------------------------
  // Repair chain
  // ---------------------------------------------------------------------------
  // Bits enter at the last SRAM and leave at SRAM 0, so image bit i belongs to
  // SRAM i / SRAM_REPAIR_BITS
  logic [N_SRAMS:0] chain_link;

  assign chain_link[N_SRAMS] = chain_in;
  assign chain_out           = chain_link[0];

  for (genvar sram = 0; sram < N_SRAMS; sram++) begin : gen_sram
    zmb_repair_reg #(
        .BITS(SRAM_REPAIR_BITS)
    ) u_repair_reg (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_shift    (chain_shift),
        .i_shift_in (chain_link[sram+1]),
        .o_shift_out(chain_link[sram]),
        .i_capture  (chain_capture),
        .i_update   (chain_update),
        .i_clear    (chain_clear),
        .o_repair   (o_sram_repair[sram])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_chain_controls_low_in_reset :
  assert property (@(posedge i_clk) !node_rst_n |-> o_core_shift == '0 && o_core_capture == '0
                   && o_core_update == '0 && o_core_scan_enable == '0);

  a_pulse_low_in_block_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_fuse_pulse && !o_fuse_prog_en);

  a_fuse_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_fuse_read || o_fuse_pulse) |-> 32'(o_fuse_addr) < FUSE_BITS);

  a_error_sticky :
  assert property (@(posedge i_clk) disable iff (!node_rst_n) o_sn_error |=> o_sn_error);

endmodule
