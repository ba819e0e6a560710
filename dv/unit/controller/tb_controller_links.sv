// =============================================================================
// tb_controller_links.sv: behavioral link master with wrapper stand-ins
// =============================================================================

module tb_controller_links #(
    parameter int N_LINKS = 4,
    parameter int LATENCY = 10
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_req_valid,
    output logic               o_req_ready,
    input  logic [        2:0] i_req_kind,
    input  logic [N_LINKS-1:0] i_req_mask,
    input  logic [       35:0] i_req_data,
    output logic               o_rsp_valid,
    output logic [       31:0] o_rsp_data,
    input  logic [N_LINKS-1:0] i_link_reset_req,
    output logic [N_LINKS-1:0] o_finish,
    output logic [N_LINKS-1:0] o_error,
    output logic [N_LINKS-1:0] o_halted,
    output logic [N_LINKS-1:0] o_locked
);

  // ---------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------
  localparam logic [2:0] KIND_WIR_UPDATE = 3'd0;
  localparam logic [2:0] KIND_DATA_WRITE = 3'd1;
  localparam logic [2:0] KIND_DATA_READ = 3'd2;
  localparam logic [2:0] KIND_CONTROL_WRITE = 3'd3;
  localparam logic [2:0] KIND_CONTROL_READ = 3'd4;

  localparam int OUTCOME_OK = 0;
  localparam int OUTCOME_ERROR = 1;
  localparam int OUTCOME_HALT = 2;
  localparam int OUTCOME_REFUSE = 3;
  localparam int OUTCOME_NEVER = 4;

  localparam int PHASE_IDLE = 0;
  localparam int PHASE_RUN = 1;
  localparam int PHASE_HALTED = 2;
  localparam int PHASE_TAIL = 3;

  localparam int PLAN_DEPTH = 8;
  localparam int LOG_DEPTH = 256;
  localparam int TAIL_CYCLES = 5;
  localparam int REFUSE_CYCLES = 3;

  // ---------------------------------------------------------------------------
  // Test controls, written by the test only
  // ---------------------------------------------------------------------------
  int                 plan_outcome  [  N_LINKS] [PLAN_DEPTH];
  int                 plan_cycles   [  N_LINKS] [PLAN_DEPTH];
  logic [       31:0] preset_word   [  N_LINKS] [        64];

  // ---------------------------------------------------------------------------
  // Observations, written here only
  // ---------------------------------------------------------------------------
  int                 cycle;
  logic [        2:0] log_kind      [LOG_DEPTH];
  logic [N_LINKS-1:0] log_mask      [LOG_DEPTH];
  logic [       35:0] log_data      [LOG_DEPTH];
  int                 log_cycle     [LOG_DEPTH];
  int                 log_count;
  int                 finish_cycle  [  N_LINKS];
  int                 reset_count   [  N_LINKS];
  int                 reset_cycle   [  N_LINKS];
  int                 overlap_count;
  int                 elements_seen [  N_LINKS];
  logic [       31:0] register_word [  N_LINKS] [        64];
  logic               refused       [  N_LINKS];
  logic [        5:0] select_addr   [  N_LINKS];
  logic               select_valid  [  N_LINKS];
  logic [        5:0] read_addr     [  N_LINKS];
  int                 phase         [  N_LINKS];
  int                 timer         [  N_LINKS];
  int                 outcome       [  N_LINKS];
  logic               busy;

  logic [        2:0] kind_r;
  logic [N_LINKS-1:0] mask_r;
  logic [       35:0] data_r;
  int                 remaining;
  logic [N_LINKS-1:0] reset_hold;

  assign o_req_ready = i_rst_n && !busy;

  function automatic logic [31:0] read_word(int k, logic [5:0] addr);
    logic [31:0] word;
    word = register_word[k][addr];
    if (addr == 6'h11) begin
      word = {27'd0, refused[k], o_locked[k], o_halted[k], o_error[k], o_finish[k]};
    end
    return word;
  endfunction

  task automatic reset_wrapper(int k);
    o_finish[k] <= 1'b0;
    o_error[k]  <= 1'b0;
    o_halted[k] <= 1'b0;
    o_locked[k] <= 1'b0;
    refused[k]     = 1'b0;
    select_addr[k] = 6'h00;
    select_valid[k] = 1'b1;
    read_addr[k]   = 6'h11;
    phase[k]       = PHASE_IDLE;
    timer[k]       = 0;
    for (int a = 0; a < 64; a++) begin
      register_word[k][a] = preset_word[k][a];
    end
  endtask

  // Effect of one request on the links of its mask, at its response
  task automatic apply_request();
    int lowest;
    lowest = -1;
    for (int k = N_LINKS - 1; k >= 0; k--) begin
      if (mask_r[k]) lowest = k;
    end
    o_rsp_data <= '0;
    for (int k = 0; k < N_LINKS; k++) begin
      if (mask_r[k]) begin
        case (kind_r)
          KIND_WIR_UPDATE: begin
            if (o_locked[k]) begin
              refused[k] = 1'b1;
              if (data_r[35:32] == 4'd2) select_valid[k] = 1'b0;
            end else if (data_r[35:32] == 4'd2) begin
              select_addr[k]  = data_r[5:0];
              select_valid[k] = 1'b1;
            end else if (data_r[35:32] == 4'd1) begin
              register_word[k][6'h0C] = data_r[31:0];
              o_locked[k] <= 1'b1;
              o_finish[k] <= 1'b0;
              o_error[k]  <= 1'b0;
              o_halted[k] <= 1'b0;
              outcome[k] = plan_outcome[k][elements_seen[k]%PLAN_DEPTH];
              timer[k]   = plan_cycles[k][elements_seen[k]%PLAN_DEPTH];
              if (outcome[k] == OUTCOME_REFUSE) timer[k] = REFUSE_CYCLES;
              phase[k] = PHASE_RUN;
              elements_seen[k]++;
            end
          end
          KIND_DATA_WRITE: begin
            // a refused SELECT drops the data that follows it
            if (select_valid[k] && select_addr[k] <= 6'h08) begin
              if (o_locked[k]) refused[k] = 1'b1;
              else register_word[k][select_addr[k]] = data_r[31:0];
            end
          end
          KIND_DATA_READ: begin
            if (k == lowest) o_rsp_data <= read_word(k, select_addr[k]);
          end
          KIND_CONTROL_WRITE: begin
            read_addr[k] = data_r[13:8];
            if (data_r[5]) refused[k] = 1'b0;
            if (data_r[1] && o_locked[k]) begin
              o_locked[k] <= 1'b0;
              o_finish[k] <= 1'b1;
              o_error[k]  <= 1'b1;
              o_halted[k] <= 1'b0;
              phase[k] = PHASE_IDLE;
              finish_cycle[k] = cycle;
            end else if (data_r[0] && phase[k] == PHASE_HALTED) begin
              o_halted[k] <= 1'b0;
              phase[k] = PHASE_TAIL;
              timer[k] = TAIL_CYCLES;
            end
          end
          KIND_CONTROL_READ: begin
            if (k == lowest) o_rsp_data <= read_word(k, read_addr[k]);
          end
          default: ;
        endcase
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Requests and wrapper timing
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    o_rsp_valid <= 1'b0;

    if (!i_rst_n) begin
      busy <= 1'b0;
      for (int k = 0; k < N_LINKS; k++) reset_wrapper(k);
    end else begin
      // request flow
      if (i_req_valid && o_req_ready) begin
        busy                           <= 1'b1;
        kind_r                         <= i_req_kind;
        mask_r                         <= i_req_mask;
        data_r                         <= i_req_data;
        remaining                      <= LATENCY;
        log_kind[log_count%LOG_DEPTH]  <= i_req_kind;
        log_mask[log_count%LOG_DEPTH]  <= i_req_mask;
        log_data[log_count%LOG_DEPTH]  <= i_req_data;
        log_cycle[log_count%LOG_DEPTH] <= cycle;
        log_count                      <= log_count + 1;
      end else if (busy) begin
        remaining <= remaining - 1;
        if (remaining == 1) begin
          busy        <= 1'b0;
          o_rsp_valid <= 1'b1;
          apply_request();
        end
      end

      // element progress
      for (int k = 0; k < N_LINKS; k++) begin
        if ((phase[k] == PHASE_RUN && outcome[k] != OUTCOME_NEVER) || phase[k] == PHASE_TAIL) begin
          timer[k] = timer[k] - 1;
          if (timer[k] <= 0) begin
            if (phase[k] == PHASE_RUN && outcome[k] == OUTCOME_HALT) begin
              o_halted[k] <= 1'b1;
              o_error[k]  <= 1'b1;
              phase[k] = PHASE_HALTED;
            end else begin
              o_locked[k] <= 1'b0;
              o_finish[k] <= 1'b1;
              o_error[k]  <= phase[k] == PHASE_TAIL || outcome[k] != OUTCOME_OK;
              phase[k] = PHASE_IDLE;
              finish_cycle[k] = cycle;
            end
          end
        end
      end

      // link resets act on the next edge, like the link master's
      for (int k = 0; k < N_LINKS; k++) begin
        if (reset_hold[k]) begin
          reset_wrapper(k);
        end
        if (i_link_reset_req[k]) begin
          reset_count[k]++;
          reset_cycle[k] = cycle;
          if (busy && mask_r[k]) overlap_count++;
        end
      end
    end
    reset_hold <= i_rst_n ? i_link_reset_req : '0;
  end

  initial begin
    cycle         = 0;
    log_count     = 0;
    overlap_count = 0;
    busy          = 1'b0;
    remaining     = 0;
    reset_hold    = '0;
    o_rsp_valid   = 1'b0;
    o_rsp_data    = '0;
    for (int k = 0; k < N_LINKS; k++) begin
      finish_cycle[k]  = 0;
      reset_count[k]   = 0;
      reset_cycle[k]   = 0;
      elements_seen[k] = 0;
      outcome[k]       = OUTCOME_OK;
      for (int n = 0; n < PLAN_DEPTH; n++) begin
        plan_outcome[k][n] = OUTCOME_OK;
        plan_cycles[k][n]  = 20;
      end
      for (int a = 0; a < 64; a++) begin
        preset_word[k][a] = {8'(k), 8'hA5, 10'd0, 6'(a)};
      end
    end
  end

endmodule
