// =============================================================================
// tb_shared_state_cover.sv: test plan cover points from internal state
// =============================================================================

module tb_shared_state_cover
  import zmb_pkg::*;
#(
    parameter int N_MACROS = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input element_t                    element,
    input logic                        walk_load,
    input logic         [         3:0] op_used,
    input logic                        walk_valid,
    input logic                        walk_last,
    input addr_t                       walk_addr,
    input logic         [         6:0] check_flags,
    input logic                        start,
    input logic                        halt_mode,
    input logic                        continue_pulse,
    input logic                        abort_pulse,
    input logic                        halted,
    input logic                        done,
    input end_code_e                   done_code,
    input logic                        op_taken,
    input queue_op_t                   op,
    input logic                        result_valid,
    input result_t                     result,
    input logic                        fail_entering,
    input fail_record_t                fail_record,
    input logic                        overflow_count_up,
    input logic         [         2:0] sequencer_state,
    input logic         [         2:0] sequencer_phase,
    input logic                        sequencer_read,
    input margin_e                     sequencer_margin,
    input logic                        sequencer_prog,
    input logic                        sequencer_erase,
    input logic                        sequencer_mass,
    input logic                        sequencer_suspend,
    input logic                        sequencer_timer_last,
    input logic                        channel_busy,
    input macro_t                      route,
    input logic                        route_pending,
    input logic         [N_MACROS-1:0] read_hit,
    input logic                        request_valid,
    input logic                        request_write,
    input logic                        request_in_range,
    input macro_t                      request_macro,
    input logic         [N_MACROS-1:0] spare_hit,
    input logic                        error_accept
);

  // ---------------------------------------------------------------------------
  // Sequencer codes
  // ---------------------------------------------------------------------------
  // Copies of the sequencer's own state and phase encodings
  localparam logic [2:0] STATE_PULSE = 3'd4;
  localparam logic [2:0] PHASE_PROGRAM = 3'd1;
  localparam logic [2:0] PHASE_SOFT = 3'd4;

  // ---------------------------------------------------------------------------
  // Element fields of an accepted element
  // ---------------------------------------------------------------------------
  logic [3:0] ops_run;

  always_comb begin
    ops_run = '0;
    for (int slot = 0; slot < 4; slot++) begin
      if (op_used[slot] && !element.op[slot][2]) ops_run[element.op[slot][1:0]] = 1'b1;
    end
  end

  cover_op_read0 :
  cover property (@(posedge clk) rst_n && walk_load && ops_run[OP_READ0[1:0]]);
  cover_op_read1 :
  cover property (@(posedge clk) rst_n && walk_load && ops_run[OP_READ1[1:0]]);
  cover_op_program :
  cover property (@(posedge clk) rst_n && walk_load && ops_run[OP_PROGRAM[1:0]]);
  cover_op_erase :
  cover property (@(posedge clk) rst_n && walk_load && ops_run[OP_ERASE[1:0]]);
  cover_count_binary :
  cover property (@(posedge clk) rst_n && walk_load && element.count_mode == COUNT_BINARY);
  cover_count_gray :
  cover property (@(posedge clk) rst_n && walk_load && element.count_mode == COUNT_GRAY);
  cover_count_lfsr :
  cover property (@(posedge clk) rst_n && walk_load && element.count_mode == COUNT_LFSR);
  cover_walk_up :
  cover property (@(posedge clk) rst_n && walk_load && !element.down);
  cover_walk_down :
  cover property (@(posedge clk) rst_n && walk_load && element.down);
  cover_row_fast :
  cover property (@(posedge clk) rst_n && walk_load && !element.column_fast);
  cover_column_fast :
  cover property (@(posedge clk) rst_n && walk_load && element.column_fast);

  // ---------------------------------------------------------------------------
  // Element end codes
  // ---------------------------------------------------------------------------
  logic element_end;

  assign element_end = rst_n && done;

  cover_refused_reserved_op :
  cover property (@(posedge clk) element_end && done_code == END_RESERVED_OP);
  cover_refused_erase_mixed :
  cover property (@(posedge clk) element_end && done_code == END_ERASE_MIXED);
  cover_refused_background :
  cover property (@(posedge clk) element_end && done_code == END_BACKGROUND_RANGE);
  cover_refused_bad_macro :
  cover property (@(posedge clk) element_end && done_code == END_BAD_MACRO);
  cover_refused_bad_range :
  cover property (@(posedge clk) element_end && done_code == END_BAD_RANGE);
  cover_refused_not_spare :
  cover property (@(posedge clk) element_end && done_code == END_NOT_SPARE);
  cover_refused_zero_to_one :
  cover property (@(posedge clk) element_end && done_code == END_ZERO_TO_ONE);

  // The check flags are held from the check until the next element
  cover_refusal_two_causes :
  cover property (@(posedge clk) element_end && done_code != END_OK && $countones(check_flags) >= 2);

  cover_timeout :
  cover property (@(posedge clk) element_end && done_code == END_TIMEOUT);

  // ---------------------------------------------------------------------------
  // Pulse loops and mass erase
  // ---------------------------------------------------------------------------
  cover_over_erase_repaired :
  cover property (@(posedge clk) rst_n && result_valid && result.kind == RES_REPAIRED);
  cover_over_erase_exhausted :
  cover property (@(posedge clk) rst_n && result_valid && result.kind == RES_OVER_ERASE && result.fail);

  cover_mass_erase :
  cover property (@(posedge clk) rst_n && sequencer_erase && sequencer_mass && !sequencer_suspend);

  // ---------------------------------------------------------------------------
  // Fail log overflow in continue mode
  // ---------------------------------------------------------------------------
  cover_log_overflow :
  cover property (@(posedge clk) rst_n && !halt_mode && overflow_count_up);

  // ---------------------------------------------------------------------------
  // Halt on the last op, then continue
  // ---------------------------------------------------------------------------
  // In halt mode no op is taken while halted, so when the first op taken after
  // a continue is the end record, the halt came from the element's last op.
  logic continued_r;

  always_ff @(posedge clk) begin
    if (!rst_n || start || op_taken) begin
      continued_r <= 1'b0;
    end else if (continue_pulse && halted) begin
      continued_r <= 1'b1;
    end
  end

  cover_continue_after_halt :
  cover property (@(posedge clk) rst_n && halt_mode && continued_r && op_taken && op.kind == QOP_END);

  // ---------------------------------------------------------------------------
  // Abort against the element state
  // ---------------------------------------------------------------------------
  cover_abort_running :
  cover property (@(posedge clk) rst_n && abort_pulse && !halted);
  cover_abort_halted :
  cover property (@(posedge clk) rst_n && abort_pulse && halted);
  cover_abort_suspended_erase :
  cover property (@(posedge clk) rst_n && abort_pulse && sequencer_erase && sequencer_suspend);

  // ---------------------------------------------------------------------------
  // Fail on the last address of a down element
  // ---------------------------------------------------------------------------
  addr_t last_addr_r;
  logic  last_addr_valid_r;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      last_addr_valid_r <= 1'b0;
    end else if (walk_valid && walk_last) begin
      last_addr_valid_r <= 1'b1;
      last_addr_r       <= walk_addr;
    end
  end

  cover_fail_last_down_address :
  cover property (@(posedge clk) rst_n && fail_entering && element.down && last_addr_valid_r &&
                  fail_record.addr == last_addr_r &&
                  fail_record.fail_type inside {FAIL_READ, FAIL_PROGRAM});

  // ---------------------------------------------------------------------------
  // Backgrounds of a 72-bit word
  // ---------------------------------------------------------------------------
  logic [15:0] backgrounds_seen_r;
  logic        uses_background;

  assign uses_background = ops_run[OP_READ0[1:0]] || ops_run[OP_READ1[1:0]] ||
                           ops_run[OP_PROGRAM[1:0]];

  // Collected over the whole run, resets included
  initial backgrounds_seen_r = '0;

  always @(posedge clk) begin
    if (rst_n && walk_load && uses_background) begin
      backgrounds_seen_r[{element.invert, element.background[2:0]}] <= 1'b1;
    end
  end

  cover_all_backgrounds :
  cover property (@(posedge clk) &backgrounds_seen_r);

  // ---------------------------------------------------------------------------
  // Functional reads against the test's state on the same macro
  // ---------------------------------------------------------------------------
  logic read_on_test;

  always_comb begin
    read_on_test = 1'b0;
    for (int m = 0; m < N_MACROS; m++) begin
      if (!route_pending && int'(route) == m && read_hit[m]) read_on_test = 1'b1;
    end
  end

  logic in_test_read;
  logic in_sweep;
  logic in_program;
  logic in_soft;
  logic in_erase;
  logic in_recovery;
  logic in_erase_last_cycle;

  assign in_test_read = sequencer_read && sequencer_margin == MARGIN_NORMAL;
  assign in_sweep     = sequencer_read &&
                        sequencer_margin inside {MARGIN_ERASE_VERIFY, MARGIN_OVER_ERASE};
  assign in_program   = sequencer_prog && sequencer_phase == PHASE_PROGRAM;
  assign in_soft      = sequencer_prog && sequencer_phase == PHASE_SOFT;
  assign in_erase     = sequencer_erase && !sequencer_suspend;
  assign in_recovery  = channel_busy && !sequencer_read && !sequencer_prog && !sequencer_erase;

  assign in_erase_last_cycle = sequencer_state == STATE_PULSE && in_erase && sequencer_timer_last;

  cover_read_in_test_read :
  cover property (@(posedge clk) read_on_test && in_test_read);
  cover_read_in_sweep :
  cover property (@(posedge clk) read_on_test && in_sweep);
  cover_read_in_program :
  cover property (@(posedge clk) read_on_test && in_program);
  cover_read_in_soft :
  cover property (@(posedge clk) read_on_test && in_soft);
  cover_read_in_erase :
  cover property (@(posedge clk) read_on_test && in_erase);
  cover_read_in_recovery :
  cover property (@(posedge clk) read_on_test && in_recovery);
  cover_read_erase_last_cycle :
  cover property (@(posedge clk) read_on_test && in_erase_last_cycle);

  // ---------------------------------------------------------------------------
  // Functional read refused by a spare sector of a locked macro
  // ---------------------------------------------------------------------------
  logic spare_refusal;

  always_comb begin
    spare_refusal = 1'b0;
    for (int m = 0; m < N_MACROS; m++) begin
      if (int'(request_macro) == m && spare_hit[m]) spare_refusal = 1'b1;
    end
  end

  cover_read_error :
  cover property (@(posedge clk) rst_n && error_accept && request_valid && !request_write &&
                  request_in_range && spare_refusal);

endmodule

bind zmb_shared_top tb_shared_state_cover #(
    .N_MACROS(N_MACROS)
) u_state_cover (
    .clk                 (i_clk),
    .rst_n               (i_rst_n),
    .element             (u_wrapper.wir_r),
    .walk_load           (u_wrapper.u_decoder.walk_load),
    .op_used             (u_wrapper.u_decoder.op_used),
    .walk_valid          (u_wrapper.u_decoder.walk_valid),
    .walk_last           (u_wrapper.u_decoder.walk_last),
    .walk_addr           (u_wrapper.u_decoder.walk_addr),
    .check_flags         ({
      u_wrapper.u_decoder.reserved_op_r,
      u_wrapper.u_decoder.erase_mixed_r,
      u_wrapper.u_decoder.background_range_r,
      u_wrapper.u_decoder.bad_macro_r,
      u_wrapper.u_decoder.bad_range_r,
      u_wrapper.u_decoder.not_spare_r,
      u_wrapper.u_decoder.zero_to_one_r
    }),
    .start               (u_wrapper.start_r),
    .halt_mode           (u_wrapper.halt_mode_r),
    .continue_pulse      (u_wrapper.continue_pulse),
    .abort_pulse         (u_wrapper.abort_pulse),
    .halted              (u_wrapper.diag_halted),
    .done                (u_wrapper.diag_done),
    .done_code           (u_wrapper.diag_done_code),
    .op_taken            (u_wrapper.queue_valid && u_wrapper.queue_ready),
    .op                  (u_wrapper.queue_op),
    .result_valid        (u_wrapper.result_valid),
    .result              (u_wrapper.result_record),
    .fail_entering       (u_wrapper.u_diag.s1_fail_r),
    .fail_record         (u_wrapper.u_diag.s1_record_r),
    .overflow_count_up   (u_wrapper.u_diag.u_fail_log.count_up),
    .sequencer_state     (u_wrapper.u_sequencer.state_r),
    .sequencer_phase     (u_wrapper.u_sequencer.u_verify.phase_r),
    .sequencer_read      (u_wrapper.u_sequencer.u_pins.read_r),
    .sequencer_margin    (u_wrapper.u_sequencer.u_verify.margin_r),
    .sequencer_prog      (u_wrapper.u_sequencer.u_pins.prog_r),
    .sequencer_erase     (u_wrapper.u_sequencer.u_pins.erase_r),
    .sequencer_mass      (u_wrapper.u_sequencer.u_pins.mass_r),
    .sequencer_suspend   (u_wrapper.u_sequencer.u_pins.suspend_r),
    .sequencer_timer_last(u_wrapper.u_sequencer.timer_last),
    .channel_busy        (u_wrapper.u_sequencer.busy),
    .route               (route_r),
    .route_pending       (route_pending),
    .read_hit            (u_func_arbiter.read_hit),
    .request_valid       (u_func_arbiter.request_valid),
    .request_write       (i_hwrite),
    .request_in_range    (u_func_arbiter.word_in_range),
    .request_macro       (u_func_arbiter.request_macro),
    .spare_hit           (u_func_arbiter.spare_hit),
    .error_accept        (u_func_arbiter.error_accept)
);
