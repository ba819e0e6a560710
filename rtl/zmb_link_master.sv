// =============================================================================
// zmb_link_master.sv: serial link master for the wrapper links
// =============================================================================

module zmb_link_master #(
    parameter int N_LINKS = 1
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
    output logic [N_LINKS-1:0] o_link_wsi,
    input  logic [N_LINKS-1:0] i_link_wso,
    output logic [N_LINKS-1:0] o_link_select_wir,
    output logic [N_LINKS-1:0] o_link_select_control,
    output logic [N_LINKS-1:0] o_link_capture,
    output logic [N_LINKS-1:0] o_link_shift,
    output logic [N_LINKS-1:0] o_link_update,
    output logic [N_LINKS-1:0] o_link_rst_n,
    input  logic [N_LINKS-1:0] i_link_finish,
    input  logic [N_LINKS-1:0] i_link_error,
    input  logic [N_LINKS-1:0] i_link_halted
);

  // ---------------------------------------------------------------------------
  // Request kinds and lengths
  // ---------------------------------------------------------------------------
  localparam logic [2:0] KIND_WIR_UPDATE = 3'd0;
  localparam logic [2:0] KIND_DATA_WRITE = 3'd1;
  localparam logic [2:0] KIND_DATA_READ = 3'd2;
  localparam logic [2:0] KIND_CONTROL_WRITE = 3'd3;
  localparam logic [2:0] KIND_CONTROL_READ = 3'd4;
  localparam logic [2:0] KIND_WIR_READ = 3'd5;

  localparam int WIR_LENGTH = 36;
  localparam int WDR_LENGTH = 32;
  localparam int COUNT_W = 6;
  localparam int RESET_CYCLES = 2;
  localparam int RESET_W = 2;

  typedef enum logic [2:0] {
    STATE_IDLE    = 3'd0,
    STATE_SETUP   = 3'd1,
    STATE_CAPTURE = 3'd2,
    STATE_SHIFT   = 3'd3,
    STATE_UPDATE  = 3'd4
  } state_e;

  logic req_wir;
  logic req_control;
  logic req_read;
  logic req_write;
  logic req_known;

  assign req_wir     = i_req_kind inside {KIND_WIR_UPDATE, KIND_WIR_READ};
  assign req_control = i_req_kind inside {KIND_CONTROL_WRITE, KIND_CONTROL_READ};
  assign req_read    = i_req_kind inside {KIND_DATA_READ, KIND_CONTROL_READ, KIND_WIR_READ};
  assign req_write   = i_req_kind inside {KIND_WIR_UPDATE, KIND_DATA_WRITE, KIND_CONTROL_WRITE};
  assign req_known   = req_read || req_write;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  // The selects lead the first enable by one cycle, because a wrapper ends a
  // read access only when it sees other selects in a cycle without enables.
  state_e               state_r;
  logic   [COUNT_W-1:0] count_r;
  logic                 write_r;
  logic                 long_r;
  logic                 select_wir_r;
  logic                 select_control_r;
  logic   [N_LINKS-1:0] mask_r;
  logic   [       35:0] transmit_r;
  logic   [       34:0] receive_r;
  logic                 rsp_valid_r;
  logic   [       31:0] rsp_data_r;

  logic                 accept;
  logic                 last_shift;
  logic                 done;
  logic   [N_LINKS-1:0] lowest_link;
  logic                 receive_bit;
  logic   [       35:0] receive_nxt;

  assign o_req_ready = state_r == STATE_IDLE && i_rst_n;
  assign accept      = i_req_valid && o_req_ready;
  assign last_shift  = state_r == STATE_SHIFT && count_r == '0;
  assign done        = state_r == STATE_UPDATE || (last_shift && !write_r);

  assign lowest_link = mask_r & (~mask_r + N_LINKS'(1));
  assign receive_bit = |(i_link_wso & lowest_link);
  assign receive_nxt = {receive_bit, receive_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= STATE_IDLE;
      count_r          <= '0;
      write_r          <= 1'b0;
      long_r           <= 1'b0;
      select_wir_r     <= 1'b0;
      select_control_r <= 1'b0;
      mask_r           <= '0;
      rsp_valid_r      <= 1'b0;
      rsp_data_r       <= '0;
    end else begin
      rsp_valid_r <= 1'b0;

      case (state_r)
        STATE_IDLE: begin
          if (accept && req_known) begin
            state_r          <= STATE_SETUP;
            count_r          <= req_wir ? COUNT_W'(WIR_LENGTH - 1) : COUNT_W'(WDR_LENGTH - 1);
            write_r          <= req_write;
            long_r           <= req_wir;
            select_wir_r     <= req_wir;
            select_control_r <= req_control;
            mask_r           <= i_req_mask;
          end else if (accept) begin
            rsp_valid_r <= 1'b1;
            rsp_data_r  <= '0;
          end
        end

        STATE_SETUP:   state_r <= write_r ? STATE_SHIFT : STATE_CAPTURE;
        STATE_CAPTURE: state_r <= STATE_SHIFT;

        STATE_SHIFT: begin
          if (count_r != '0) begin
            count_r <= count_r - COUNT_W'(1);
          end else if (write_r) begin
            state_r <= STATE_UPDATE;
          end
        end

        default: ;
      endcase

      if (done) begin
        state_r          <= STATE_IDLE;
        select_wir_r     <= 1'b0;
        select_control_r <= 1'b0;
        mask_r           <= '0;
        rsp_valid_r      <= 1'b1;
        rsp_data_r       <= '0;
        if (!write_r) rsp_data_r <= long_r ? receive_nxt[31:0] : receive_nxt[35:4];
      end
    end
  end

  // Shift data is loaded at the accept edge and needs no reset
  always_ff @(posedge i_clk) begin
    if (accept) begin
      transmit_r <= i_req_data;
      receive_r  <= '0;
    end else if (state_r == STATE_SHIFT) begin
      transmit_r <= {1'b0, transmit_r[35:1]};
      receive_r  <= receive_nxt[35:1];
    end
  end

  assign o_rsp_valid           = rsp_valid_r;
  assign o_rsp_data            = rsp_data_r;

  // ---------------------------------------------------------------------------
  // Link outputs
  // ---------------------------------------------------------------------------
  assign o_link_wsi            = {N_LINKS{transmit_r[0]}} & mask_r;
  assign o_link_select_wir     = {N_LINKS{select_wir_r}} & mask_r;
  assign o_link_select_control = {N_LINKS{select_control_r}} & mask_r;
  assign o_link_capture        = {N_LINKS{state_r == STATE_CAPTURE}} & mask_r;
  assign o_link_shift          = {N_LINKS{state_r == STATE_SHIFT}} & mask_r;
  assign o_link_update         = {N_LINKS{state_r == STATE_UPDATE}} & mask_r;

  assign o_finish              = i_link_finish;
  assign o_error               = i_link_error;
  assign o_halted              = i_link_halted;

  // ---------------------------------------------------------------------------
  // Link resets
  // ---------------------------------------------------------------------------
  logic [N_LINKS-1:0][RESET_W-1:0] reset_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_count_r <= '0;
    end else begin
      for (int link = 0; link < N_LINKS; link++) begin
        if (i_link_reset_req[link]) begin
          reset_count_r[link] <= RESET_W'(RESET_CYCLES);
        end else if (reset_count_r[link] != '0) begin
          reset_count_r[link] <= reset_count_r[link] - RESET_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int link = 0; link < N_LINKS; link++) begin
      o_link_rst_n[link] = reset_count_r[link] == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  links_in_range :
  assert property (@(posedge i_clk) N_LINKS >= 1 && N_LINKS <= 4)
  else $error("N_LINKS out of range");

  enables_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_link_capture != '0, o_link_shift != '0, o_link_update != '0}
  ))
  else $error("more than one link enable in a cycle");

  selects_stable_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != STATE_IDLE && !done |=> $stable(
      {select_wir_r, select_control_r, mask_r}
  ))
  else $error("link select or mask changed during a request");

  response_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> o_req_ready)
  else $error("response while a request is in progress");

  response_is_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && !accept |=> !o_rsp_valid)
  else $error("response longer than one cycle");

endmodule
