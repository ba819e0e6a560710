// =============================================================================
// tb_shared_cover.sv: cover points of the shared top from its ports
// =============================================================================

module tb_shared_cover
  import zmb_pkg::*;
#(
    parameter int N_MACROS = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [        11:0]       paddr,
    input logic [        31:0]       pwdata,
    input logic [        31:0]       prdata,
    input logic                      pready,
    input logic                      pslverr,
    input logic                      hsel,
    input logic [        31:0]       haddr,
    input logic [         1:0]       htrans,
    input logic                      hwrite,
    input logic                      hready,
    input logic                      hreadyout,
    input logic                      hresp,
    input logic [N_MACROS-1:0][16:0] flash_addr,
    input logic [N_MACROS-1:0]       flash_read,
    input logic [N_MACROS-1:0][ 1:0] flash_margin,
    input logic [N_MACROS-1:0]       flash_prog,
    input logic [N_MACROS-1:0]       flash_erase,
    input logic [N_MACROS-1:0]       flash_erase_mass,
    input logic [N_MACROS-1:0]       flash_suspend,
    input logic [N_MACROS-1:0]       flash_busy
);

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  localparam logic [6:0] WORD_START_ADDR = 7'h00;
  localparam logic [6:0] WORD_CONTROL = 7'h10;
  localparam logic [6:0] WORD_STATUS = 7'h11;
  localparam logic [6:0] WORD_ERR_ADDR = 7'h12;
  localparam logic [6:0] WORD_OVERFLOW = 7'h16;
  localparam logic [6:0] WORD_LOG_ADDR = 7'h18;
  localparam logic [6:0] WORD_STAGE = 7'h30;
  localparam logic [6:0] WORD_COMMAND = 7'h31;

  // ---------------------------------------------------------------------------
  // APB monitor
  // ---------------------------------------------------------------------------
  logic       apb_access;
  logic       apb_write;
  logic       apb_read;
  logic [6:0] word;

  assign apb_access = rst_n && psel && penable && pready && paddr[11:9] == 3'd0;
  assign apb_write  = apb_access && pwrite && !pslverr;
  assign apb_read   = apb_access && !pwrite;
  assign word       = paddr[8:2];

  element_t        stage;
  element_t        element;
  logic     [16:0] start_addr;
  logic            command;
  logic            running;
  logic            halted;

  assign command = apb_write && word == WORD_COMMAND && pwdata[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      halted  <= 1'b0;
    end else begin
      if (apb_write && word == WORD_STAGE) stage <= element_t'(pwdata);
      if (apb_write && word == WORD_START_ADDR) start_addr <= pwdata[16:0];
      if (command) begin
        element <= stage;
        running <= 1'b1;
        halted  <= 1'b0;
      end
      if (apb_read && word == WORD_STATUS) begin
        running <= prdata[3];
        halted  <= prdata[2];
      end
      if (apb_write && word == WORD_CONTROL && pwdata[1:0] != 2'b00) halted <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Element fields at the command
  // ---------------------------------------------------------------------------
  logic [3:0] ops_used;
  logic       op_reserved;
  logic       op_erase;

  always_comb begin
    ops_used    = '0;
    op_reserved = stage.count_mode == COUNT_RESERVED;
    op_erase    = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (i <= int'(stage.op_count_m1)) begin
        if (stage.op[i][2]) op_reserved = 1'b1;
        else ops_used[stage.op[i][1:0]] = 1'b1;
        if (stage.op[i] == OP_ERASE) op_erase = 1'b1;
      end
    end
  end

  cover_op_read0 :
  cover property (@(posedge clk) command && ops_used[OP_READ0[1:0]]);
  cover_op_read1 :
  cover property (@(posedge clk) command && ops_used[OP_READ1[1:0]]);
  cover_op_program :
  cover property (@(posedge clk) command && ops_used[OP_PROGRAM[1:0]]);
  cover_op_erase :
  cover property (@(posedge clk) command && ops_used[OP_ERASE[1:0]]);
  cover_count_binary :
  cover property (@(posedge clk) command && stage.count_mode == COUNT_BINARY);
  cover_count_gray :
  cover property (@(posedge clk) command && stage.count_mode == COUNT_GRAY);
  cover_count_lfsr :
  cover property (@(posedge clk) command && stage.count_mode == COUNT_LFSR);
  cover_walk_up :
  cover property (@(posedge clk) command && !stage.down);
  cover_walk_down :
  cover property (@(posedge clk) command && stage.down);
  cover_row_fast :
  cover property (@(posedge clk) command && !stage.column_fast);
  cover_column_fast :
  cover property (@(posedge clk) command && stage.column_fast);

  // Two causes the decoder can see from the element alone
  cover_refusal_two_causes :
  cover property (@(posedge clk) command && op_reserved &&
                  ((op_erase && stage.op_count_m1 != 2'd0) || stage.background > 4'd7));

  // ---------------------------------------------------------------------------
  // Status and fail records read back
  // ---------------------------------------------------------------------------
  logic       status_read;
  logic [3:0] end_code;
  logic       record_read;
  logic [2:0] fail_type;

  assign status_read = apb_read && word == WORD_STATUS && prdata[0];
  assign end_code    = prdata[11:8];
  assign record_read = apb_read && (word == WORD_ERR_ADDR || word == WORD_LOG_ADDR) && prdata[31];
  assign fail_type   = prdata[23:21];

  cover_refused_reserved_op:
  cover property (@(posedge clk) status_read && end_code == END_RESERVED_OP);
  cover_refused_erase_mixed :
  cover property (@(posedge clk) status_read && end_code == END_ERASE_MIXED);
  cover_refused_background :
  cover property (@(posedge clk) status_read && end_code == END_BACKGROUND_RANGE);
  cover_refused_bad_macro :
  cover property (@(posedge clk) status_read && end_code == END_BAD_MACRO);
  cover_refused_bad_range :
  cover property (@(posedge clk) status_read && end_code == END_BAD_RANGE);
  cover_refused_not_spare :
  cover property (@(posedge clk) status_read && end_code == END_NOT_SPARE);
  cover_refused_zero_to_one :
  cover property (@(posedge clk) status_read && end_code == END_ZERO_TO_ONE);
  cover_over_erase_repaired :
  cover property (@(posedge clk) record_read && fail_type == FAIL_OVER_ERASE_REPAIRED);
  cover_over_erase_exhausted :
  cover property (@(posedge clk) record_read && fail_type == FAIL_OVER_ERASE);
  cover_timeout :
  cover property (@(posedge clk) status_read && end_code == END_TIMEOUT);

  // Log full in continue mode: 16 entries held and overflow counting
  cover_log_overflow :
  cover property (@(posedge clk) apb_read && word == WORD_OVERFLOW && prdata[23:0] != '0);

  // Binary down walks end on the start address of the range
  cover_fail_last_down_address :
  cover property (@(posedge clk) record_read && element.down && element.count_mode == COUNT_BINARY &&
                  prdata[16:0] == start_addr);

  // ---------------------------------------------------------------------------
  // Halt, continue and abort
  // ---------------------------------------------------------------------------
  logic continue_write;
  logic abort_write;
  logic suspended_erase;

  assign continue_write  = apb_write && word == WORD_CONTROL && pwdata[0];
  assign abort_write     = apb_write && word == WORD_CONTROL && pwdata[1];
  assign suspended_erase = |(flash_erase & flash_suspend);

  cover_continue_after_halt :
  cover property (@(posedge clk) continue_write && halted);
  cover_abort_running :
  cover property (@(posedge clk) abort_write && running && !halted);
  cover_abort_halted :
  cover property (@(posedge clk) abort_write && halted);
  cover_abort_suspended_erase :
  cover property (@(posedge clk) abort_write && suspended_erase);

  // ---------------------------------------------------------------------------
  // Mass erase pin
  // ---------------------------------------------------------------------------
  cover_mass_erase :
  cover property (@(posedge clk) |(flash_erase & flash_erase_mass));

  // ---------------------------------------------------------------------------
  // Functional reads against the state of their macro
  // ---------------------------------------------------------------------------
  logic                     ahb_address;
  logic [         1:0]      target;
  logic [N_MACROS-1:0][1:0] last_margin;

  assign ahb_address = rst_n && hsel && htrans[1] && hready && !hwrite;
  assign target      = haddr[21:20];

  always_ff @(posedge clk)
    for (int m = 0; m < N_MACROS; m++)
      if (flash_read[m]) last_margin[m] <= flash_margin[m];

  logic target_valid;
  logic in_test_read;
  logic in_sweep;
  logic in_program;
  logic in_soft;
  logic in_erase;
  logic in_recovery;

  assign target_valid = int'(target) < N_MACROS;

  always_comb begin
    in_test_read = 1'b0;
    in_sweep     = 1'b0;
    in_program   = 1'b0;
    in_soft      = 1'b0;
    in_erase     = 1'b0;
    in_recovery  = 1'b0;
    if (target_valid) begin
      in_test_read = flash_read[target] && flash_margin[target] != MARGIN_ERASE_VERIFY;
      in_sweep     = flash_read[target] && flash_margin[target] == MARGIN_ERASE_VERIFY;
      in_soft      = flash_prog[target] && last_margin[target] == MARGIN_OVER_ERASE;
      in_program   = flash_prog[target] && last_margin[target] != MARGIN_OVER_ERASE;
      in_erase     = flash_erase[target] && !flash_suspend[target];
      in_recovery  = flash_busy[target] && !flash_read[target] && !flash_prog[target] && !in_erase;
    end
  end

  cover_read_in_test_read :
  cover property (@(posedge clk) ahb_address && in_test_read);
  cover_read_in_sweep :
  cover property (@(posedge clk) ahb_address && in_sweep);
  cover_read_in_program :
  cover property (@(posedge clk) ahb_address && in_program);
  cover_read_in_soft :
  cover property (@(posedge clk) ahb_address && in_soft);
  cover_read_in_erase :
  cover property (@(posedge clk) ahb_address && in_erase);
  cover_read_in_recovery :
  cover property (@(posedge clk) ahb_address && in_recovery);

  logic [1:0] erase_target;

  always_ff @(posedge clk) erase_target <= target;

  // The erase pin falls one cycle later when the pulse ends there
  cover_read_erase_last_cycle :
  cover property (@(posedge clk) (ahb_address && in_erase) ##1 (rst_n && !flash_erase[erase_target]));

  cover_read_error :
  cover property (@(posedge clk) rst_n && hresp && !hreadyout && running);

  // ---------------------------------------------------------------------------
  // Reset against pulses, suspends and bus phases
  // ---------------------------------------------------------------------------
  cover_reset_in_pulse :
  cover property (@(posedge clk) (rst_n && |(flash_prog | (flash_erase & ~flash_suspend))) ##1 !rst_n);
  cover_reset_in_suspended_erase :
  cover property (@(posedge clk) (rst_n && suspended_erase) ##1 !rst_n);
  cover_reset_in_ahb_data :
  cover property (@(posedge clk) ahb_address ##1 !rst_n);

  cover_apb_first_cycle :
  cover property (@(posedge clk) !rst_n ##1 (rst_n && psel));
  cover_ahb_first_cycle :
  cover property (@(posedge clk) !rst_n ##1 (rst_n && hsel && htrans[1]));

  // ---------------------------------------------------------------------------
  // Backgrounds of a 72-bit word
  // ---------------------------------------------------------------------------
  logic [15:0] backgrounds_seen;

  initial backgrounds_seen = '0;

  always @(posedge clk)
    if (command && stage.background <= 4'd7)
      backgrounds_seen[{stage.invert, stage.background[2:0]}] <= 1'b1;

  cover_all_backgrounds :
  cover property (@(posedge clk) &backgrounds_seen);

endmodule
