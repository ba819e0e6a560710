// =============================================================================
// zmb_apb_regs.sv: APB4 register block of the shared variant
// =============================================================================

module zmb_apb_regs
  import zmb_pkg::*;
#(
    parameter int N_MACROS    = 4,
    parameter int SECTOR_BITS = 6,
    parameter int ROW_BITS    = 7,
    parameter int COL_BITS    = 4
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_psel,
    input  logic                           i_penable,
    input  logic                           i_pwrite,
    input  logic      [        11:0]       i_paddr,
    input  logic      [        31:0]       i_pwdata,
    input  logic      [         3:0]       i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are accepted and not checked
    input  logic      [         2:0]       i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [        31:0]       o_prdata,
    output logic                           o_pready,
    output logic                           o_pslverr,
    output logic                           o_irq,
    output logic                           o_wir_write,
    output element_t                       o_wir_data,
    input  logic                           i_wir_refused,
    output logic                           o_reg_write,
    output logic                           o_reg_read,
    output reg_addr_t                      o_reg_read_addr,
    output reg_addr_t                      o_reg_addr,
    output reg_data_t                      o_reg_wdata,
    input  reg_data_t                      i_reg_rdata,
    input  logic                           i_reg_refused,
    input  logic                           i_locked,
    input  logic                           i_finish,
    input  logic                           i_error,
    input  logic                           i_halted,
    input  macro_t                         i_macro,
    output logic      [N_MACROS-1:0][63:0] o_spare_map
);

  // ---------------------------------------------------------------------------
  // Word map
  // ---------------------------------------------------------------------------
  localparam int WORD_W = 7;

  localparam logic [WORD_W-1:0] WORD_WRAPPER_LAST = 7'h2F;
  localparam logic [WORD_W-1:0] WORD_ELEMENT_STAGE = 7'h30;
  localparam logic [WORD_W-1:0] WORD_COMMAND = 7'h31;
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE = 7'h32;
  localparam logic [WORD_W-1:0] WORD_INFO = 7'h33;
  localparam logic [WORD_W-1:0] WORD_SPARE_BASE = 7'h38;
  localparam logic [WORD_W-1:0] WORD_SPARE_LAST = 7'h3F;

  localparam int COMMAND_NEW = 0;

  localparam int IRQ_FINISH = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_HALTED = 2;
  localparam int IRQ_W = 3;

  localparam logic [7:0] INFO_VERSION = 8'd1;

  localparam int SPARE_HALF_W = 32;

  // ---------------------------------------------------------------------------
  // Setup phase
  // ---------------------------------------------------------------------------
  logic              setup_phase;
  logic              access_phase;
  logic [WORD_W-1:0] setup_word;
  logic              setup_wrapper;

  assign setup_phase   = i_psel & ~i_penable;
  assign access_phase  = i_psel & i_penable;
  assign setup_word    = i_paddr[8:2];
  assign setup_wrapper = i_paddr[11:9] == '0 && setup_word <= WORD_WRAPPER_LAST;

  // The transfer is registered in its setup phase, so the access phase decodes
  // and writes from flops. These flops have no reset, because every use is
  // gated by PSEL, PENABLE and setup_valid_r.
  logic [WORD_W-1:0] word_r;
  logic              page_zero_r;
  logic              write_r;
  logic              full_strobe_r;
  logic [      31:0] wdata_r;

  always_ff @(posedge i_clk) begin
    if (setup_phase) begin
      word_r        <= setup_word;
      page_zero_r   <= i_paddr[11:9] == '0;
      write_r       <= i_pwrite;
      full_strobe_r <= i_pstrb == 4'hF;
      wdata_r       <= i_pwdata;
    end
  end

  // Loaded in every cycle, reset cycles included. An access phase whose setup
  // phase met reset finds it low and is refused like one that meets reset, so
  // a master that was not reset never gets OKAY for a transfer the block did
  // not take.
  logic setup_valid_r;

  always_ff @(posedge i_clk) begin
    setup_valid_r <= setup_phase & i_rst_n;
  end

  // ---------------------------------------------------------------------------
  // Access phase decode
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] word;
  logic              page_zero;
  logic              full_strobe;

  assign word        = word_r;
  assign page_zero   = page_zero_r;
  assign full_strobe = full_strobe_r;

  logic   is_wrapper;
  logic   is_stage;
  logic   is_command;
  logic   is_irq_enable;
  logic   is_info;
  logic   is_spare;
  macro_t spare_macro;
  logic   spare_high;

  assign spare_macro = word[2:1];
  assign spare_high = word[0];
  assign is_wrapper = page_zero && word <= WORD_WRAPPER_LAST;
  assign is_stage = page_zero && word == WORD_ELEMENT_STAGE;
  assign is_command = page_zero && word == WORD_COMMAND;
  assign is_irq_enable = page_zero && word == WORD_IRQ_ENABLE;
  assign is_info = page_zero && word == WORD_INFO;

  assign is_spare      = page_zero && word >= WORD_SPARE_BASE && word <= WORD_SPARE_LAST
                      && 32'(spare_macro) < N_MACROS;

  // ---------------------------------------------------------------------------
  // Write qualification
  // ---------------------------------------------------------------------------
  logic write_cycle;
  logic spare_locked;
  logic spare_write;
  logic write_unmapped;

  assign write_cycle    = access_phase & setup_valid_r & write_r & i_rst_n & full_strobe;
  assign spare_locked   = i_locked && i_macro == spare_macro;
  assign spare_write    = write_cycle & is_spare & ~spare_locked;
  assign write_unmapped = ~(is_wrapper | is_stage | is_command | is_irq_enable | is_spare);

  // ---------------------------------------------------------------------------
  // Wrapper parallel port
  // ---------------------------------------------------------------------------
  element_t stage_r;

  assign o_reg_read      = setup_phase & ~i_pwrite & setup_wrapper & i_rst_n;
  assign o_reg_read_addr = reg_addr_t'(setup_word);
  assign o_reg_write     = write_cycle & is_wrapper;
  assign o_reg_addr      = reg_addr_t'(word);
  assign o_reg_wdata     = wdata_r;
  assign o_wir_write     = write_cycle & is_command & wdata_r[COMMAND_NEW];
  assign o_wir_data      = stage_r;

  // ---------------------------------------------------------------------------
  // Local registers
  // ---------------------------------------------------------------------------
  logic [   IRQ_W-1:0]       irq_enable_r;
  logic [N_MACROS-1:0][63:0] spare_r;
  logic                      irq_r;
  logic [   IRQ_W-1:0]       irq_sources;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r      <= '0;
      irq_enable_r <= '0;
    end else begin
      if (write_cycle && is_stage) begin
        stage_r <= wdata_r;
      end
      if (write_cycle && is_irq_enable) begin
        irq_enable_r <= wdata_r[IRQ_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_r <= '0;
    end else if (spare_write) begin
      spare_r[spare_macro][spare_high*SPARE_HALF_W+:SPARE_HALF_W] <= wdata_r;
    end
  end

  assign irq_sources[IRQ_FINISH] = i_finish;
  assign irq_sources[IRQ_ERROR]  = i_error;
  assign irq_sources[IRQ_HALTED] = i_halted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |(irq_enable_r & irq_sources);
    end
  end

  assign o_irq       = irq_r;
  assign o_spare_map = spare_r;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [31:0] local_rdata;

  always_comb begin
    local_rdata = '0;
    if (is_stage) begin
      local_rdata = stage_r;
    end
    if (is_irq_enable) begin
      local_rdata[IRQ_W-1:0] = irq_enable_r;
    end
    if (is_info) begin
      local_rdata[2:0]   = 3'(N_MACROS);
      local_rdata[11:8]  = 4'(SECTOR_BITS);
      local_rdata[15:12] = 4'(ROW_BITS);
      local_rdata[19:16] = 4'(COL_BITS);
      local_rdata[31:24] = INFO_VERSION;
    end
    if (is_spare) begin
      local_rdata = spare_r[spare_macro][spare_high*SPARE_HALF_W+:SPARE_HALF_W];
    end
  end

  // PRDATA comes from flops alone. It keeps the last register read until the
  // next setup phase, and reads 0 after a write, a reset or a setup phase in
  // reset.
  logic read_r;

  always_ff @(posedge i_clk) begin
    if (setup_phase || !i_rst_n) begin
      read_r <= ~i_pwrite & i_rst_n;
    end
  end

  assign o_prdata = read_r ? (is_wrapper ? i_reg_rdata : local_rdata) : '0;

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  // The wrapper refusals are decoded here from the lock and the registered
  // word rather than taken from the wrapper's refused flags, which carry the
  // write strobe and so would put PENABLE deep into PSLVERR. Assertions below
  // hold the two in step.
  logic wrapper_refuses;
  logic command_refused;
  logic write_error;

  assign wrapper_refuses = (reg_addr_t'(word) <= REG_MAX_PULSES) ? i_locked
                         : (reg_addr_t'(word) != REG_CONTROL);
  assign command_refused = wdata_r[COMMAND_NEW] & i_locked;

  assign write_error = ~full_strobe
                    | write_unmapped
                    | is_info
                    | (is_wrapper & wrapper_refuses)
                    | (is_command & command_refused)
                    | (is_spare & spare_locked);

  // The error during reset is combinational so that an access phase meeting the
  // reset never completes OKAY
  assign o_pready = 1'b1;
  assign o_pslverr = access_phase & (~i_rst_n | ~setup_valid_r | (write_r & write_error));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  apb_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup_phase |=> access_phase && $stable(
      {i_paddr, i_pwrite, i_pwdata}
  ))
  else $error("APB setup phase not followed by a stable access phase");

  reg_read_is_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_read |=> !o_reg_read)
  else $error("wrapper read longer than one cycle");

  reg_write_is_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_write |=> !o_reg_write)
  else $error("wrapper write longer than one cycle");

  no_write_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_reg_write && !o_wir_write && !o_reg_read)
  else $error("wrapper access issued during reset");

  reset_setup_refused :
  assert property (@(posedge i_clk) setup_phase && !i_rst_n |=> !access_phase || o_pslverr
                   && !write_cycle && !o_reg_write && !o_wir_write && o_prdata == '0)
  else $error("access phase after a setup phase in reset was not refused");

  reset_access_refused :
  assert property (@(posedge i_clk) access_phase && !i_rst_n |-> o_pslverr && !write_cycle)
  else $error("access phase in reset completed without PSLVERR");

  wrapper_refusal_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reg_write |-> i_reg_refused == wrapper_refuses)
  else $error("wrapper refusal differs from the decoded refusal");

  command_refusal_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wir_write |-> i_wir_refused == command_refused)
  else $error("WIR refusal differs from the decoded refusal");

  for (genvar m = 0; m < N_MACROS; m++) begin : g_spare_check
    spare_stable_while_locked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_locked && 32'(i_macro) == m |=> $stable(
        spare_r[m]
    ))
    else $error("spare map of the locked macro changed");
  end

endmodule
