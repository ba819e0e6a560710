// =============================================================================
// zmb_controller.sv: dedicated variant program controller and system port
// =============================================================================

module zmb_controller
  import zmb_pkg::*;
#(
    parameter int N_MACROS = 4
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_sys_valid,
    output logic                      o_sys_ready,
    input  logic [         3:0]       i_sys_cmd,
    input  logic [         1:0]       i_sys_wrapper,
    /* verilator lint_off UNUSEDSIGNAL */  // bits 7:6 reach no RAM word or register
    input  logic [         7:0]       i_sys_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [        31:0]       i_sys_wdata,
    output logic                      o_sys_rsp_valid,
    output logic                      o_sys_rsp_error,
    output logic [        31:0]       o_sys_rdata,
    output logic                      o_rom_read,
    output logic [         5:0]       o_rom_addr,
    input  logic [        31:0]       i_rom_data,
    output logic                      o_ram_write,
    output logic [         5:0]       o_ram_write_addr,
    output logic [        31:0]       o_ram_write_data,
    output logic                      o_ram_read,
    output logic [         5:0]       o_ram_read_addr,
    input  logic [        31:0]       i_ram_read_data,
    output logic                      o_link_req_valid,
    input  logic                      i_link_req_ready,
    output logic [         2:0]       o_link_req_kind,
    output logic [N_MACROS-1:0]       o_link_req_mask,
    output logic [        35:0]       o_link_req_data,
    input  logic                      i_link_rsp_valid,
    input  logic [        31:0]       i_link_rsp_data,
    output logic [N_MACROS-1:0]       o_link_reset_req,
    input  logic [N_MACROS-1:0]       i_finish,
    input  logic [N_MACROS-1:0]       i_error,
    input  logic [N_MACROS-1:0]       i_halted,
    input  logic [N_MACROS-1:0]       i_locked,
    output logic [N_MACROS-1:0][63:0] o_spare_map,
    output logic                      o_done,
    output logic                      o_fail,
    output logic                      o_halted
);

  // ---------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------
  localparam int PC_W = 6;
  localparam int COUNT_W = 16;
  localparam int WRAPPER_FIELD_W = 4;

  typedef logic [PC_W-1:0] pc_t;

  typedef enum logic [3:0] {
    OPCODE_END         = 4'd0,
    OPCODE_SELECT      = 4'd1,
    OPCODE_WRITE_REG   = 4'd2,
    OPCODE_ELEMENT     = 4'd3,
    OPCODE_LOAD_COUNT  = 4'd4,
    OPCODE_LOOP        = 4'd5,
    OPCODE_JUMP        = 4'd6,
    OPCODE_BRANCH_FAIL = 4'd7,
    OPCODE_NOMINAL     = 4'd8
  } opcode_e;

  typedef enum logic [3:0] {
    CMD_STATUS          = 4'd0,
    CMD_LOAD_RAM        = 4'd1,
    CMD_WRITE_SPARE     = 4'd2,
    CMD_READ_SPARE      = 4'd3,
    CMD_START           = 4'd4,
    CMD_RESUME          = 4'd5,
    CMD_WRAPPER_READ    = 4'd6,
    CMD_WRAPPER_WRITE   = 4'd7,
    CMD_WRAPPER_CONTROL = 4'd8,
    CMD_LINK_RESET      = 4'd9
  } command_e;

  // Link master request kinds
  localparam logic [2:0] LINK_WIR_UPDATE = 3'd0;
  localparam logic [2:0] LINK_DATA_WRITE = 3'd1;
  localparam logic [2:0] LINK_DATA_READ = 3'd2;
  localparam logic [2:0] LINK_CONTROL_WRITE = 3'd3;
  localparam logic [2:0] LINK_CONTROL_READ = 3'd4;

  // WIR opcodes of the serial wrapper
  localparam logic [3:0] WIR_ELEMENT = 4'd1;
  localparam logic [3:0] WIR_SELECT = 4'd2;

  // Control WDR read address field
  localparam int CONTROL_READ_ADDR_LSB = 8;

  // System port STATUS word
  localparam int SYS_STATUS_BUSY = 0;
  localparam int SYS_STATUS_DONE = 1;
  localparam int SYS_STATUS_FAIL = 2;
  localparam int SYS_STATUS_HALTED = 3;
  localparam int SYS_STATUS_HALTED_LINES = 4;
  localparam int SYS_STATUS_INCOMPLETE = 8;
  localparam int SYS_STATUS_ERROR_LINES = 12;

  // The link master holds a link reset low for two cycles after the request
  // pulse, and a request accepted before the third cycle would shift into it
  localparam int RESET_CYCLES = 3;
  localparam int RESET_COUNT_W = $clog2(RESET_CYCLES + 1);

  localparam logic [N_MACROS-1:0] PRESENT = '1;

  // ---------------------------------------------------------------------------
  // Shared declarations
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    PROG_IDLE,
    PROG_FETCH,
    PROG_DECODE,
    PROG_OPERAND,
    PROG_ELEMENT,
    PROG_LINK,
    PROG_WAIT,
    PROG_HALTED,
    PROG_DONE,
    PROG_NOMINAL
  } prog_state_e;

  typedef enum logic [1:0] {
    LINK_IDLE,
    LINK_REQUEST,
    LINK_RESPONSE,
    LINK_RESET
  } link_state_e;

  typedef enum logic [1:0] {
    SYS_IDLE,
    SYS_LINK,
    SYS_RESET
  } sys_state_e;

  prog_state_e                  prog_state_r;
  link_state_e                  link_state_r;
  sys_state_e                   sys_state_r;

  logic                         prog_running;
  logic                         prog_element_active;

  // Job requests into the link sequencer
  logic                         prog_job_start;
  logic                         prog_job_two_steps;
  logic        [           2:0] prog_job_kind       [2];
  logic        [          35:0] prog_job_data       [2];
  logic                         sys_job_start;
  logic                         sys_job_two_steps;
  logic        [           2:0] sys_job_kind        [2];
  logic        [          35:0] sys_job_data        [2];
  logic        [  N_MACROS-1:0] sys_job_mask;
  logic                         job_done_r;
  logic                         reset_done_r;

  logic        [  N_MACROS-1:0] selected_r;
  logic        [  N_MACROS-1:0] reset_accept;

  // ---------------------------------------------------------------------------
  // System port decode
  // ---------------------------------------------------------------------------
  logic                         sys_accept;
  command_e                     sys_command;
  logic                         wrapper_present;
  logic        [  N_MACROS-1:0] wrapper_onehot;
  logic                         wrapper_locked;
  logic        [REG_ADDR_W-1:0] sys_reg_addr;

  assign o_sys_ready = i_rst_n & (sys_state_r == SYS_IDLE);
  assign sys_accept = i_sys_valid & o_sys_ready;
  assign sys_command = command_e'(i_sys_cmd);
  assign sys_reg_addr = i_sys_addr[REG_ADDR_W-1:0];
  assign wrapper_present = 32'(i_sys_wrapper) < N_MACROS;

  always_comb begin
    wrapper_onehot = '0;
    for (int k = 0; k < N_MACROS; k++) begin
      wrapper_onehot[k] = 32'(i_sys_wrapper) == k;
    end
  end

  // A wrapper counts as locked from the ELEMENT update on, before its own lock
  // line has risen
  logic [N_MACROS-1:0] element_locked;

  assign element_locked = selected_r & {N_MACROS{prog_element_active}};
  assign wrapper_locked = |(wrapper_onehot & (i_locked | element_locked));

  logic sys_refused;

  always_comb begin
    case (sys_command)
      CMD_STATUS:          sys_refused = 1'b0;
      CMD_LOAD_RAM:        sys_refused = prog_running | (prog_state_r == PROG_HALTED);
      CMD_WRITE_SPARE:     sys_refused = ~wrapper_present | wrapper_locked;
      CMD_READ_SPARE:      sys_refused = 1'b0;
      CMD_START:           sys_refused = prog_running | (|(PRESENT & i_locked));
      CMD_RESUME:          sys_refused = prog_state_r != PROG_HALTED;
      CMD_WRAPPER_READ:    sys_refused = ~wrapper_present | prog_running;
      CMD_WRAPPER_WRITE:   sys_refused = ~wrapper_present | prog_running;
      CMD_WRAPPER_CONTROL: sys_refused = ~wrapper_present | prog_running;
      CMD_LINK_RESET:      sys_refused = 1'b0;
      default:             sys_refused = 1'b1;
    endcase
  end

  logic sys_start;
  logic sys_resume;
  logic sys_link_reset;
  logic sys_spare_write;

  assign sys_start        = sys_accept & ~sys_refused & (sys_command == CMD_START);
  assign sys_resume       = sys_accept & ~sys_refused & (sys_command == CMD_RESUME);
  assign sys_link_reset   = sys_accept & wrapper_present & (sys_command == CMD_LINK_RESET);
  assign sys_spare_write  = sys_accept & ~sys_refused & (sys_command == CMD_WRITE_SPARE);
  assign reset_accept     = wrapper_onehot & {N_MACROS{sys_link_reset}};

  assign o_ram_write      = sys_accept & ~sys_refused & (sys_command == CMD_LOAD_RAM);
  assign o_ram_write_addr = i_sys_addr[PC_W-1:0];
  assign o_ram_write_data = i_sys_wdata;

  // ---------------------------------------------------------------------------
  // Wrapper access jobs
  // ---------------------------------------------------------------------------
  assign sys_job_mask     = wrapper_onehot;

  always_comb begin
    sys_job_start     = 1'b0;
    sys_job_two_steps = 1'b1;
    sys_job_kind[0]   = LINK_WIR_UPDATE;
    sys_job_data[0]   = {WIR_SELECT, 26'd0, sys_reg_addr};
    sys_job_kind[1]   = LINK_DATA_READ;
    sys_job_data[1]   = '0;

    if (sys_accept && !sys_refused) begin
      case (sys_command)
        // A locked wrapper refuses SELECT, so its registers are read through
        // the read address of the control WDR
        CMD_WRAPPER_READ: begin
          sys_job_start = 1'b1;
          if (wrapper_locked) begin
            sys_job_kind[0] = LINK_CONTROL_WRITE;
            sys_job_data[0] = 36'(sys_reg_addr) << CONTROL_READ_ADDR_LSB;
            sys_job_kind[1] = LINK_CONTROL_READ;
          end
        end
        // CONTROL is never refused, so its write takes the control WDR, which
        // a locked wrapper accepts too
        CMD_WRAPPER_WRITE: begin
          sys_job_start = 1'b1;
          if (sys_reg_addr == REG_CONTROL) begin
            sys_job_two_steps = 1'b0;
            sys_job_kind[0]   = LINK_CONTROL_WRITE;
            sys_job_data[0]   = {30'd0, i_sys_wdata[5:0]};
          end else begin
            sys_job_kind[1] = LINK_DATA_WRITE;
            sys_job_data[1] = {4'd0, i_sys_wdata};
          end
        end
        CMD_WRAPPER_CONTROL: begin
          sys_job_start     = 1'b1;
          sys_job_two_steps = 1'b0;
          sys_job_kind[0]   = LINK_CONTROL_WRITE;
          sys_job_data[0]   = {30'd0, i_sys_wdata[5:0]};
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // System port state and response
  // ---------------------------------------------------------------------------
  logic [N_MACROS-1:0] incomplete_r;
  logic                done_r;
  logic                fail_r;
  logic [        63:0] spare_r      [N_MACROS];
  logic [        31:0] job_rdata_r;

  logic [        31:0] status_word;
  logic [        31:0] spare_word;

  always_comb begin
    status_word                                           = '0;
    status_word[SYS_STATUS_BUSY]                          = prog_running;
    status_word[SYS_STATUS_DONE]                          = done_r;
    status_word[SYS_STATUS_FAIL]                          = fail_r;
    status_word[SYS_STATUS_HALTED]                        = prog_state_r == PROG_HALTED;
    status_word[SYS_STATUS_HALTED_LINES+:WRAPPER_FIELD_W] = WRAPPER_FIELD_W'(i_halted);
    status_word[SYS_STATUS_INCOMPLETE+:WRAPPER_FIELD_W]   = WRAPPER_FIELD_W'(incomplete_r);
    status_word[SYS_STATUS_ERROR_LINES+:WRAPPER_FIELD_W]  = WRAPPER_FIELD_W'(i_error);

    spare_word                                            = '0;
    for (int k = 0; k < N_MACROS; k++) begin
      if (wrapper_onehot[k]) begin
        spare_word = i_sys_addr[0] ? spare_r[k][63:32] : spare_r[k][31:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sys_state_r     <= SYS_IDLE;
      o_sys_rsp_valid <= 1'b0;
      o_sys_rsp_error <= 1'b0;
      o_sys_rdata     <= '0;
    end else begin
      o_sys_rsp_valid <= 1'b0;

      case (sys_state_r)
        SYS_IDLE: begin
          if (sys_accept) begin
            if (sys_job_start) begin
              sys_state_r <= SYS_LINK;
            end else if (sys_link_reset) begin
              sys_state_r <= SYS_RESET;
            end else begin
              o_sys_rsp_valid <= 1'b1;
              o_sys_rsp_error <= sys_refused;
              o_sys_rdata     <= '0;
              if (sys_command == CMD_STATUS) begin
                o_sys_rdata <= status_word;
              end else if (sys_command == CMD_READ_SPARE) begin
                o_sys_rdata <= spare_word;
              end
            end
          end
        end
        SYS_LINK: begin
          if (job_done_r) begin
            sys_state_r     <= SYS_IDLE;
            o_sys_rsp_valid <= 1'b1;
            o_sys_rsp_error <= 1'b0;
            o_sys_rdata     <= job_rdata_r;
          end
        end
        SYS_RESET: begin
          if (reset_done_r) begin
            sys_state_r     <= SYS_IDLE;
            o_sys_rsp_valid <= 1'b1;
            o_sys_rsp_error <= 1'b0;
            o_sys_rdata     <= '0;
          end
        end
        /* verilator coverage_off */ default: sys_state_r <= SYS_IDLE;  // Only an upset reaches the fourth code of the two-bit state
      endcase  /* verilator coverage_on */
    end
  end

  // ---------------------------------------------------------------------------
  // Spare maps
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < N_MACROS; k++) begin
        spare_r[k] <= '0;
      end
    end else if (sys_spare_write) begin
      for (int k = 0; k < N_MACROS; k++) begin
        if (wrapper_onehot[k]) begin
          if (i_sys_addr[0]) begin
            spare_r[k][63:32] <= i_sys_wdata;
          end else begin
            spare_r[k][31:0] <= i_sys_wdata;
          end
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < N_MACROS; k++) begin
      o_spare_map[k] = spare_r[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Link sequencer
  // ---------------------------------------------------------------------------
  // Runs one job of one or two link requests. Link resets are issued only
  // between requests, because the link master keeps shifting a link that is
  // reset mid-request and the wrapper would then take a torn WIR update.
  logic                     job_valid_r;
  logic                     job_step_r;
  logic                     job_two_steps_r;
  logic [              2:0] job_kind_r      [2];
  logic [             35:0] job_data_r      [2];
  logic [     N_MACROS-1:0] job_mask_r;
  logic [     N_MACROS-1:0] reset_pending_r;
  logic [RESET_COUNT_W-1:0] reset_count_r;

  assign o_link_req_valid = link_state_r == LINK_REQUEST;
  assign o_link_req_kind  = job_kind_r[job_step_r];
  assign o_link_req_data  = job_data_r[job_step_r];
  assign o_link_req_mask  = job_mask_r;
  assign o_link_reset_req = (link_state_r == LINK_IDLE) ? reset_pending_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_state_r    <= LINK_IDLE;
      job_valid_r     <= 1'b0;
      job_step_r      <= 1'b0;
      job_two_steps_r <= 1'b0;
      job_mask_r      <= '0;
      reset_pending_r <= '0;
      reset_count_r   <= '0;
      job_done_r      <= 1'b0;
      reset_done_r    <= 1'b0;
    end else begin
      job_done_r   <= 1'b0;
      reset_done_r <= 1'b0;

      // Job launch and mask upkeep
      if (prog_job_start) begin
        job_valid_r     <= 1'b1;
        job_step_r      <= 1'b0;
        job_two_steps_r <= prog_job_two_steps;
        job_mask_r      <= selected_r & ~reset_accept;
      end else if (sys_job_start) begin
        job_valid_r     <= 1'b1;
        job_step_r      <= 1'b0;
        job_two_steps_r <= sys_job_two_steps;
        job_mask_r      <= sys_job_mask;
      end else begin
        job_mask_r <= job_mask_r & ~reset_accept;
      end

      // Reset requests
      reset_pending_r <= reset_pending_r | reset_accept;
      if (link_state_r == LINK_IDLE) begin
        reset_pending_r <= reset_accept;
      end

      case (link_state_r)
        LINK_IDLE: begin
          if (|reset_pending_r) begin
            link_state_r  <= LINK_RESET;
            reset_count_r <= RESET_COUNT_W'(RESET_CYCLES);
          end else if (job_valid_r) begin
            link_state_r <= LINK_REQUEST;
          end
        end
        LINK_REQUEST: begin
          if (i_link_req_ready) begin
            link_state_r <= LINK_RESPONSE;
          end
        end
        LINK_RESPONSE: begin
          if (i_link_rsp_valid) begin
            link_state_r <= LINK_IDLE;
            if (job_two_steps_r && !job_step_r) begin
              job_step_r <= 1'b1;
              // A locked wrapper refused the SELECT, so the data would land in
              // the register it selected before, CONTROL for example
              if (job_kind_r[1] == LINK_DATA_WRITE) begin
                job_mask_r <= job_mask_r & ~i_locked & ~reset_accept;
              end
            end else begin
              job_valid_r <= 1'b0;
              job_done_r  <= 1'b1;
            end
          end
        end
        LINK_RESET: begin
          reset_count_r <= reset_count_r - 1'b1;
          if (reset_count_r == RESET_COUNT_W'(1)) begin
            link_state_r <= LINK_IDLE;
            reset_done_r <= 1'b1;
          end
        end
        /* verilator coverage_off */ default: link_state_r <= LINK_IDLE;  // Every two-bit code is named, so this default is kept for synthesis only
      endcase  /* verilator coverage_on */
    end
  end

  always_ff @(posedge i_clk) begin
    if (prog_job_start) begin
      job_kind_r <= prog_job_kind;
      job_data_r <= prog_job_data;
    end else if (sys_job_start) begin
      job_kind_r <= sys_job_kind;
      job_data_r <= sys_job_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_link_rsp_valid) begin
      job_rdata_r <= i_link_rsp_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Instruction fetch
  // ---------------------------------------------------------------------------
  pc_t                    pc_r;
  logic                   ram_source_r;
  logic                   fetch;
  logic    [        31:0] instruction;
  opcode_e                opcode;
  pc_t                    target;
  logic    [N_MACROS-1:0] select_mask;

  assign fetch           = (prog_state_r == PROG_FETCH) || (prog_state_r == PROG_OPERAND);
  assign o_rom_read      = fetch & ~ram_source_r;
  assign o_rom_addr      = pc_r;
  assign o_ram_read      = fetch & ram_source_r;
  assign o_ram_read_addr = pc_r;

  assign instruction     = ram_source_r ? i_ram_read_data : i_rom_data;
  assign opcode          = opcode_e'(instruction[31:28]);
  assign target          = instruction[PC_W-1:0];
  assign select_mask     = instruction[N_MACROS-1:0];

  // ---------------------------------------------------------------------------
  // Nominal pulse settings
  // ---------------------------------------------------------------------------
  localparam int NOMINAL_WRITES = 5;
  localparam int NOMINAL_INDEX_W = $clog2(NOMINAL_WRITES + 1);

  typedef logic [NOMINAL_INDEX_W-1:0] nominal_index_t;

  localparam reg_data_t MAX_PULSES_NOMINAL = REG_DATA_W'({
    SOFT_MAX_RESET, ERASE_MAX_RESET, PROG_MAX_RESET
  });

  nominal_index_t nominal_index_r;
  reg_addr_t      nominal_register;
  reg_data_t      nominal_value;

  // verilog_format: off
  always_comb begin
    case (nominal_index_r)
      nominal_index_t'(0): begin nominal_register = REG_PROG_WIDTH;     nominal_value = REG_DATA_W'(PROG_WIDTH_RESET);     end
      nominal_index_t'(1): begin nominal_register = REG_SOFT_WIDTH;     nominal_value = REG_DATA_W'(SOFT_WIDTH_RESET);     end
      nominal_index_t'(2): begin nominal_register = REG_ERASE_WIDTH;    nominal_value = REG_DATA_W'(ERASE_WIDTH_RESET);    end
      nominal_index_t'(3): begin nominal_register = REG_ERASE_PRESCALE; nominal_value = REG_DATA_W'(ERASE_PRESCALE_RESET); end
      default:             begin nominal_register = REG_MAX_PULSES;     nominal_value = MAX_PULSES_NOMINAL;                end
    endcase
  end
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Program sequence
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] count_r;
  logic               branch_error_r;
  logic               wait_halted;
  logic               wait_finished;
  logic               after_element_r;

  assign prog_running = (prog_state_r != PROG_IDLE) && (prog_state_r != PROG_HALTED)
                     && (prog_state_r != PROG_DONE);

  assign prog_element_active = (prog_state_r == PROG_ELEMENT) || (prog_state_r == PROG_WAIT)
                            || (prog_state_r == PROG_HALTED)
                            || ((prog_state_r == PROG_LINK) && after_element_r);

  assign wait_halted = |(selected_r & i_halted);
  assign wait_finished = &(i_finish | ~selected_r);

  always_comb begin
    prog_job_start     = 1'b0;
    prog_job_two_steps = 1'b0;
    prog_job_kind[0]   = LINK_WIR_UPDATE;
    prog_job_data[0]   = {WIR_ELEMENT, instruction};
    prog_job_kind[1]   = LINK_DATA_WRITE;
    prog_job_data[1]   = {14'd0, instruction[21:0]};

    if (prog_state_r == PROG_ELEMENT) begin
      prog_job_start = 1'b1;
    end else if (prog_state_r == PROG_DECODE && opcode == OPCODE_WRITE_REG) begin
      prog_job_start     = 1'b1;
      prog_job_two_steps = 1'b1;
      prog_job_data[0]   = {WIR_SELECT, 26'd0, instruction[27:22]};
    end else if (prog_state_r == PROG_NOMINAL) begin
      prog_job_start     = 1'b1;
      prog_job_two_steps = 1'b1;
      prog_job_data[0]   = {WIR_SELECT, 26'd0, nominal_register};
      prog_job_data[1]   = {4'd0, nominal_value};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prog_state_r    <= PROG_IDLE;
      pc_r            <= '0;
      ram_source_r    <= 1'b0;
      selected_r      <= '0;
      incomplete_r    <= '0;
      count_r         <= '0;
      branch_error_r  <= 1'b0;
      after_element_r <= 1'b0;
      nominal_index_r <= nominal_index_t'(NOMINAL_WRITES);
      done_r          <= 1'b0;
      fail_r          <= 1'b0;
    end else begin
      case (prog_state_r)
        PROG_FETCH: prog_state_r <= PROG_DECODE;

        PROG_DECODE: begin
          pc_r         <= pc_r + 1'b1;
          prog_state_r <= PROG_FETCH;
          case (opcode)
            OPCODE_END: begin
              prog_state_r <= PROG_DONE;
              done_r       <= 1'b1;
            end
            OPCODE_SELECT: selected_r <= select_mask & PRESENT & ~incomplete_r;
            OPCODE_WRITE_REG: begin
              prog_state_r    <= PROG_LINK;
              after_element_r <= 1'b0;
            end
            OPCODE_ELEMENT:    prog_state_r <= PROG_OPERAND;
            OPCODE_LOAD_COUNT: count_r <= instruction[COUNT_W-1:0];
            OPCODE_LOOP: begin
              if (count_r != '0) begin
                count_r <= count_r - 1'b1;
                pc_r    <= target;
              end
            end
            OPCODE_JUMP: pc_r <= target;
            OPCODE_BRANCH_FAIL: begin
              if (branch_error_r) begin
                pc_r <= target;
              end
            end
            OPCODE_NOMINAL: begin
              prog_state_r    <= PROG_NOMINAL;
              after_element_r <= 1'b0;
              nominal_index_r <= '0;
            end
            default: begin
              prog_state_r <= PROG_DONE;
              done_r       <= 1'b1;
              fail_r       <= 1'b1;
            end
          endcase
        end

        PROG_OPERAND: prog_state_r <= PROG_ELEMENT;

        PROG_ELEMENT: begin
          pc_r            <= pc_r + 1'b1;
          prog_state_r    <= PROG_LINK;
          after_element_r <= 1'b1;
        end

        // An accepting wrapper drops finish by the link response, so the wait
        // may look at the lines from the next cycle on
        PROG_LINK: begin
          if (job_done_r) begin
            if (after_element_r) begin
              prog_state_r <= PROG_WAIT;
            end else if (nominal_index_r != nominal_index_t'(NOMINAL_WRITES)) begin
              prog_state_r <= PROG_NOMINAL;
            end else begin
              prog_state_r <= PROG_FETCH;
            end
          end
        end

        PROG_NOMINAL: begin
          prog_state_r    <= PROG_LINK;
          nominal_index_r <= nominal_index_r + 1'b1;
        end

        PROG_WAIT: begin
          if (wait_halted) begin
            prog_state_r <= PROG_HALTED;
          end else if (wait_finished) begin
            prog_state_r   <= PROG_FETCH;
            branch_error_r <= |(selected_r & i_error);
            if (|(selected_r & i_error)) begin
              fail_r <= 1'b1;
            end
          end
        end

        PROG_HALTED: begin
          if (sys_resume) begin
            prog_state_r <= PROG_WAIT;
          end
        end

        default: ;
      endcase

      // Start from idle, done or halted
      if (sys_start) begin
        prog_state_r    <= PROG_FETCH;
        pc_r            <= '0;
        ram_source_r    <= i_sys_addr[0];
        selected_r      <= '0;
        incomplete_r    <= '0;
        count_r         <= '0;
        branch_error_r  <= 1'b0;
        done_r          <= 1'b0;
        fail_r          <= 1'b0;
        nominal_index_r <= nominal_index_t'(NOMINAL_WRITES);
      end

      // Link reset drops the wrapper from the wait
      if (|reset_accept) begin
        selected_r   <= selected_r & ~reset_accept;
        incomplete_r <= incomplete_r | reset_accept;
        fail_r       <= 1'b1;
        if (prog_state_r == PROG_DECODE && opcode == OPCODE_SELECT) begin
          selected_r <= select_mask & PRESENT & ~incomplete_r & ~reset_accept;
        end
      end
    end
  end

  assign o_done   = done_r;
  assign o_fail   = fail_r;
  assign o_halted = prog_state_r == PROG_HALTED;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_sys_ready)
  else $error("system port ready during reset");

  link_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_link_req_valid && !i_link_req_ready |=> o_link_req_valid && $stable(
      {o_link_req_kind, o_link_req_mask, o_link_req_data}
  ))
  else $error("link request changed before it was accepted");

  link_reset_between_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |o_link_reset_req |-> i_link_req_ready && !o_link_req_valid)
  else $error("link reset issued with a request in flight");

  one_job_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (prog_job_start || sys_job_start) |-> !job_valid_r && !(prog_job_start && sys_job_start))
  else $error("link job started while another runs");

  no_response_without_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sys_state_r != SYS_IDLE |-> !sys_accept)
  else $error("system command accepted while one is in progress");

  no_link_job_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prog_state_r == PROG_WAIT || prog_state_r == PROG_HALTED |-> !job_valid_r || sys_state_r == SYS_LINK)
  else $error("program link job still open during the wait");

  ram_quiet_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_write |-> !prog_running)
  else $error("instruction RAM written while a program runs");

  incomplete_never_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (selected_r & incomplete_r) == '0)
  else $error("an incomplete wrapper is still selected");

  no_wrapper_access_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sys_job_start |-> !prog_running)
  else $error("system port reached a wrapper while the program runs");

  nominal_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nominal_index_r <= nominal_index_t'(NOMINAL_WRITES))
  else $error("nominal write index out of range");

  nominal_only_between_elements :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prog_state_r == PROG_NOMINAL |-> !after_element_r && !job_valid_r)
  else $error("nominal write started inside an element or a link job");

  data_write_to_unlocked_wrappers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_link_req_valid && o_link_req_kind == LINK_DATA_WRITE |-> (o_link_req_mask & i_locked) == '0)
  else $error("register data sent to a locked wrapper");

  // The running states cover the element window before the lock lines rise
  start_with_wrappers_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sys_start |-> !prog_running && (PRESENT & i_locked) == '0)
  else $error("START accepted while a wrapper is locked");

endmodule
