// =============================================================================
// zmb_sr_repair_formal.sv: repair controller ownership, pulses and autoload
// =============================================================================

module zmb_sr_repair_formal
  import zmb_repair_pkg::*;
#(
    parameter int CHECK          = 1,
    parameter int CHAIN_BITS     = 6,
    parameter int FUSE_BITS      = 64,
    parameter int T_FUSE_ACC     = 1,
    parameter int WATCHDOG_LIMIT = 4,
    parameter int AUTOLOAD_BOUND = 100
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_reg_write,
    input logic       [ 7:0] i_reg_addr,
    input logic       [31:0] i_reg_wdata,
    input logic              i_node_shift,
    input logic              i_node_scan_in,
    input logic              i_node_capture,
    input logic              i_node_update,
    input logic              i_chain_out,
    input fuse_word_t        i_fuse_rdata,
    input logic              i_fuse_busy
);

  // verilog_format: off
  localparam int CHECK_OWNER    = 1;
  localparam int CHECK_PROGRAM  = 2;
  localparam int CHECK_AUTOLOAD = 3;
  localparam int CHECK_STREAM   = 4;
  localparam int CHECK_ADDRESS  = 5;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Controller and fuse port
  // ---------------------------------------------------------------------------
  // Reads have no side effect, so the register address shows STATUS in every
  // cycle without a write, and the harness learns the controller's state from
  // the port alone.
  logic       [ 7:0] view_addr;
  logic       [ 7:0] reg_addr;
  logic       [31:0] reg_rdata;
  logic              reg_hit;
  logic              node_scan_out;
  logic              chain_shift;
  logic              chain_in;
  logic              chain_capture;
  logic              chain_update;
  logic              chain_clear;
  logic              req_valid;
  logic              req_ready;
  fuse_op_e          req_op;
  fuse_addr_t        req_addr;
  logic              req_margin;
  logic              done;
  fuse_word_t        rdata;
  logic              timeout;
  width_t            pulse_width;
  width_t            prog_setup;
  width_t            prog_hold;
  logic              prog_on;
  logic              repair_valid;
  logic              repair_error;
  fuse_addr_t        fuse_addr;
  logic              fuse_read;
  logic              fuse_margin;
  logic              fuse_prog_en;
  logic              fuse_pulse;

  assign reg_addr = i_reg_write ? i_reg_addr : view_addr;

  zmb_repair_ctrl #(
      .CHAIN_BITS(CHAIN_BITS),
      .FUSE_BITS (FUSE_BITS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reg_write    (i_reg_write),
      .i_reg_read     (1'b0),
      .i_reg_addr     (reg_addr),
      .i_reg_wdata    (i_reg_wdata),
      .o_reg_rdata    (reg_rdata),
      .o_reg_hit      (reg_hit),
      .i_node_shift   (i_node_shift),
      .i_node_scan_in (i_node_scan_in),
      .o_node_scan_out(node_scan_out),
      .i_node_capture (i_node_capture),
      .i_node_update  (i_node_update),
      .o_chain_shift  (chain_shift),
      .o_chain_in     (chain_in),
      .i_chain_out    (i_chain_out),
      .o_chain_capture(chain_capture),
      .o_chain_update (chain_update),
      .o_chain_clear  (chain_clear),
      .o_req_valid    (req_valid),
      .i_req_ready    (req_ready),
      .o_req_op       (req_op),
      .o_req_addr     (req_addr),
      .o_req_margin   (req_margin),
      .i_done         (done),
      .i_rdata        (rdata),
      .i_timeout      (timeout),
      .o_pulse_width  (pulse_width),
      .o_prog_setup   (prog_setup),
      .o_prog_hold    (prog_hold),
      .i_prog_on      (prog_on),
      .o_repair_valid (repair_valid),
      .o_repair_error (repair_error)
  );

  zmb_fuse_sequencer #(
      .FUSE_BITS     (FUSE_BITS),
      .T_FUSE_ACC    (T_FUSE_ACC),
      .WATCHDOG_LIMIT(WATCHDOG_LIMIT)
  ) u_fuse_sequencer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (req_valid),
      .o_req_ready   (req_ready),
      .i_req_op      (req_op),
      .i_req_addr    (req_addr),
      .i_req_margin  (req_margin),
      .o_done        (done),
      .o_rdata       (rdata),
      .o_timeout     (timeout),
      .i_pulse_width (pulse_width),
      .i_prog_setup  (prog_setup),
      .i_prog_hold   (prog_hold),
      .o_prog_on     (prog_on),
      .o_fuse_addr   (fuse_addr),
      .o_fuse_read   (fuse_read),
      .o_fuse_margin (fuse_margin),
      .i_fuse_rdata  (i_fuse_rdata),
      .o_fuse_prog_en(fuse_prog_en),
      .o_fuse_pulse  (fuse_pulse),
      .i_fuse_busy   (i_fuse_busy)
  );

  // ---------------------------------------------------------------------------
  // Reset at the first cycle
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign check = started_r && i_rst_n;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Register writes come at most every other cycle, as at BUS_WIDTH 8 and 16
  logic past_write_r;

  always_ff @(posedge i_clk) past_write_r <= i_reg_write;

  assume property (@(posedge i_clk) !(i_reg_write && past_write_r));

  // ---------------------------------------------------------------------------
  // Controller state seen at the register port
  // ---------------------------------------------------------------------------
  // CHAIN_ACCESS and the command code change only at a command write or a
  // reset, so a write cycle takes them from the cycle before. BUSY can also
  // fall when a command ends, so in a write cycle it is the last one seen and
  // may still read 1.
  logic                   show_status;
  logic                   busy_hold_r;
  logic                   access_hold_r;
  logic       [CMD_W-1:0] command_hold_r;
  logic                   busy;
  logic                   access;
  logic       [CMD_W-1:0] command;
  logic                   dropped;

  assign view_addr   = REG_STATUS;
  assign show_status = !i_reg_write;

  assign busy    = show_status ? reg_rdata[ST_BUSY] : busy_hold_r;
  assign access  = show_status ? reg_rdata[ST_CHAIN_ACCESS] : access_hold_r;
  assign command = show_status ? reg_rdata[ST_COMMAND_MSB:ST_COMMAND_LSB] : command_hold_r;
  assign dropped = reg_rdata[ST_DROPPED];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_hold_r    <= 1'b1;
      access_hold_r  <= 1'b0;
      command_hold_r <= '0;
    end else begin
      busy_hold_r    <= busy;
      access_hold_r  <= access;
      command_hold_r <= command;
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  // The port view matches the controller, chain access is only held in the
  // states that move no chain, and an idle controller has no fuse request
  // open. State codes 0, 14 and 15 are idle, READ and READ_WAIT.
  if (CHECK != CHECK_AUTOLOAD) begin : gen_helpers
    logic sequencer_active;
    logic request_open;

    assign sequencer_active = u_fuse_sequencer.state_r != 3'd0 || u_fuse_sequencer.done_r;
    assign request_open = u_dut.req_pending_r || u_dut.stream_inflight;

    // One part runs at a time, each in one of its own states
    one_part_running :
    assert property (@(posedge i_clk)
      !check || (
        u_dut.load_state <= 4'd13 && u_dut.program_state <= 4'd10 &&
        u_dut.read_state <= 2'd2 &&
        2'(u_dut.load_state != '0) + 2'(u_dut.program_state != '0) +
          2'(u_dut.read_state != '0) <= 2'd1));

    // BUSY may have fallen unseen in a write cycle
    view_matches :
    assert property (@(posedge i_clk)
      !check || ((busy == u_dut.busy || !show_status) && (!u_dut.busy || busy) &&
                 access == u_dut.access_r && command == u_dut.status_cmd_r));

    access_in_quiet_states :
    assert property (@(posedge i_clk)
      !check || !u_dut.access_r || u_dut.state_r inside {5'd0, 5'd14, 5'd15});

    // Fuse stream on only in the passes that read it, and no stream read or
    // own request open where none can be. A timeout cancels a restart in its
    // own cycle, so a pass that ends at the watchdog leaves the stream off.
    logic stream_pass;

    assign stream_pass = u_dut.state_r inside {[5'd1 : 5'd3], [5'd5 : 5'd10], 5'd20};

    stream_off :
    assert property (@(posedge i_clk) !check || !u_dut.stream_r || stream_pass);

    stream_closed :
    assert property (@(posedge i_clk)
      !check || !(u_dut.state_r inside {5'd0, 5'd5, 5'd10, [5'd12 : 5'd19], 5'd24, 5'd25}) ||
        !u_dut.stream_inflight);

    own_request_closed :
    assert property (@(posedge i_clk)
      !check || !(u_dut.state_r inside {[5'd0 : 5'd14], [5'd16 : 5'd18], 5'd25}) ||
        !u_dut.req_pending_r);

    // Reads of the autoload stay inside the fuses. A timeout in the start step
    // skips the restart, so the clear and finish steps are left out.
    stream_in_range :
    assert property (@(posedge i_clk)
      !check || !(u_dut.state_r inside {[5'd2 : 5'd11]}) || (
        32'(u_dut.u_decoder.last_r) <= (FUSE_BITS - 1) / 32 &&
        u_dut.u_decoder.word_r <= u_dut.u_decoder.last_r &&
        (!u_dut.u_decoder.ended_r || u_dut.u_decoder.word_r == u_dut.u_decoder.last_r)));

    // In the apply pass the window ends where the reads have reached. The
    // check pass has made sure that the session fits in the fuses.
    logic [19:0] session_start;
    logic [19:0] session_end;
    logic [19:0] consumed;
    logic [19:0] arrived;
    logic        applying;

    assign session_start = 20'(u_dut.last_start_r);
    assign session_end = session_start + 20'd48 + 20'(u_dut.last_length_r);
    assign applying = u_dut.state_r inside {[5'd6 : 5'd9]};

    always_comb begin
      unique case (u_dut.state_r)
        5'd6:    consumed = session_start;
        5'd7:    consumed = session_start + 20'd32;
        5'd8:    consumed = session_end - 20'd16 - 20'(u_dut.remaining_r);
        default: consumed = session_end - 20'd16;
      endcase
      arrived = 20'({(u_dut.u_decoder.ended_r ? u_dut.u_decoder.last_r + 1'b1 :
                       u_dut.u_decoder.word_r), 5'b0}) -
          (u_dut.u_decoder.inflight_r ? 20'd32 : 20'd0);
    end

    // Pulse states of the sequencer belong to a pulse request of a PROGRAM.
    // Controller states 16 to 25 are the steps of PROGRAM, and the enable is
    // high only from the program pass to the enable-off step.
    sequencer_pulse_owned :
    assert property (@(posedge i_clk)
      !check || (
        (!u_fuse_sequencer.pulse_r || (u_fuse_sequencer.state_r == 3'd5 &&
                                       u_fuse_sequencer.prog_en_r)) &&
        (!(u_fuse_sequencer.state_r inside {[3'd3 : 3'd7]}) ||
         (u_fuse_sequencer.prog_en_r && u_dut.req_pending_r)) &&
        (!u_fuse_sequencer.prog_en_r || u_dut.state_r inside {[5'd19 : 5'd24]}) &&
        (!(u_dut.state_r inside {[5'd19 : 5'd25]}) || u_dut.u_program.programming_r) &&
        (!(u_dut.state_r inside {[5'd16 : 5'd25]}) ||
         u_dut.status_cmd_r == CMD_W'(CMD_PROGRAM)) &&
        (u_dut.state_r != 5'd24 || !u_dut.req_pending_r ||
         u_fuse_sequencer.state_r == 3'd7 ||
         (u_fuse_sequencer.done_r && !u_fuse_sequencer.prog_en_r))));

    session_checked :
    assert property (@(posedge i_clk)
      !check || 20'(u_dut.u_load.cursor_r) <= 20'(FUSE_BITS) && (u_dut.state_r != 5'd3 || (
        20'(u_dut.u_load.next_start_r) <= 20'(FUSE_BITS) &&
        20'(u_dut.u_load.next_start_r) >= 20'(u_dut.u_load.cursor_r) + 20'd48)));

    session_found :
    assert property (@(posedge i_clk)
      !check || ((!u_dut.u_load.found_r || session_end <= 20'(FUSE_BITS)) &&
                 (!(u_dut.state_r inside {[5'd5 : 5'd11]}) || u_dut.u_load.found_r)));

    apply_window :
    assert property (@(posedge i_clk)
      !check || !applying || (
        session_end <= 20'(FUSE_BITS) &&
        u_dut.stream_r && !u_dut.req_pending_r &&
        (u_dut.state_r != 5'd8 || 20'(u_dut.remaining_r) <= 20'(u_dut.last_length_r)) &&
        20'(u_dut.u_decoder.last_r) == (session_end - 1'b1) >> 5 &&
        u_dut.u_decoder.word_r <= u_dut.u_decoder.last_r &&
        (!u_dut.u_decoder.ended_r || u_dut.u_decoder.word_r == u_dut.u_decoder.last_r) &&
        (u_dut.u_decoder.first_r ? (
            u_dut.state_r == 5'd6 && u_dut.u_decoder.fill_r == '0 &&
            20'(u_dut.u_decoder.skip_r) == session_start[4:0] &&
            (u_dut.u_decoder.ended_r ? u_dut.u_decoder.inflight_r &&
                 20'(u_dut.u_decoder.word_r) == session_start >> 5 :
             20'(u_dut.u_decoder.word_r) ==
                 (session_start >> 5) + (u_dut.u_decoder.inflight_r ? 20'd1 : 20'd0))) :
         consumed + 20'(u_dut.u_decoder.fill_r) == arrived)));

    one_request_open :
    assert property (@(posedge i_clk)
      !check || (sequencer_active == request_open &&
                 !(u_dut.req_pending_r && u_dut.stream_inflight)));

    sequencer_done_when_idle :
    assert property (@(posedge i_clk)
      !check || !u_fuse_sequencer.done_r || u_fuse_sequencer.state_r == 3'd0);

    sequencer_watchdog_idle :
    assert property (@(posedge i_clk)
      !check || u_fuse_sequencer.state_r != 3'd0 || u_fuse_sequencer.watchdog_r == '0);
  end

  // ---------------------------------------------------------------------------
  // Chain ownership
  // ---------------------------------------------------------------------------
  if (CHECK == CHECK_OWNER) begin : gen_owner
    logic node_strobe;
    logic past_drop_r;

    assign node_strobe = i_node_shift || i_node_capture || i_node_update;

    always_ff @(posedge i_clk) past_drop_r <= i_rst_n && !access && node_strobe;

    // With access held the chain takes exactly the node's strobes
    node_owns_chain :
    assert property (@(posedge i_clk)
      !check || !access || (
        chain_shift == i_node_shift &&
        chain_in == i_node_scan_in &&
        chain_capture == i_node_capture &&
        chain_update == i_node_update &&
        !chain_clear &&
        node_scan_out == i_chain_out));

    // Without access the node sees no chain, and an idle controller moves none
    node_kept_off :
    assert property (@(posedge i_clk) !check || access || !node_scan_out);

    idle_chain_still :
    assert property (@(posedge i_clk)
      !check || access || busy ||
        !(chain_shift || chain_capture || chain_update || chain_clear));

    strobe_dropped :
    assert property (@(posedge i_clk) !check || !past_drop_r || !show_status || dropped);
  end

  // ---------------------------------------------------------------------------
  // Program pulses
  // ---------------------------------------------------------------------------
  if (CHECK == CHECK_PROGRAM) begin : gen_program
    logic program_running;

    assign program_running = busy && command == CMD_W'(CMD_PROGRAM);

    pulse_with_enable :
    assert property (@(posedge i_clk) !check || !fuse_pulse || fuse_prog_en);

    pulse_in_program :
    assert property (@(posedge i_clk) !check || !fuse_pulse || program_running);

    enable_in_program :
    assert property (@(posedge i_clk) !check || !fuse_prog_en || program_running);
  end

  // ---------------------------------------------------------------------------
  // Fuse stream between passes
  // ---------------------------------------------------------------------------
  // The last cycle of a pass counts as idle, because the stream flop and the
  // read in flight seen there are what the next command starts with
  if (CHECK == CHECK_STREAM) begin : gen_stream
    logic passes_idle;

    assign passes_idle = (!u_dut.load_busy || u_dut.load_idle_nxt) &&
        (!u_dut.program_busy || u_dut.program_idle_nxt);

    stream_idle :
    assert property (@(posedge i_clk)
      !check || !passes_idle || (!u_dut.stream_r && !u_dut.stream_inflight));
  end

  // ---------------------------------------------------------------------------
  // Pulse addresses
  // ---------------------------------------------------------------------------
  // The session end is the one fixed by the size pass, whatever image the
  // chain gives in the later rotations
  if (CHECK == CHECK_ADDRESS) begin : gen_address
    logic [19:0] session_first;
    logic [19:0] session_end;
    logic [19:0] payload_end;
    logic [19:0] length;
    logic [19:0] cursor;
    logic [19:0] seg_first;
    logic [19:0] seg_end;
    logic [19:0] retry_addr;
    logic        pulse_request;
    logic        sized;
    logic        taking;
    logic        pulse_held;

    assign session_first = 20'(u_dut.fuse_end);
    assign session_end   = 20'(u_dut.u_program.session_end_r);
    assign payload_end   = 20'(u_dut.u_program.payload_end_r);
    assign length        = 20'(u_dut.u_program.length_r);
    assign cursor        = 20'(u_dut.u_program.u_encoder.cursor_r);
    assign seg_first     = 20'(u_dut.u_program.seg_addr_r);
    assign seg_end       = seg_first + 20'(u_dut.u_program.seg_len_r);
    assign retry_addr    = 20'(u_dut.u_program.retry_addr_r);
    assign pulse_request = req_valid && req_op == FUSE_PULSE;
    assign sized         = u_dut.state_r inside {[5'd19 : 5'd25]};
    assign taking        = u_dut.state_r inside {[5'd19 : 5'd22]};
    assign pulse_held    = u_fuse_sequencer.state_r inside {[3'd3 : 3'd6]};

    pulse_request_in_session :
    assert property (@(posedge i_clk)
      !check || !pulse_request ||
        (20'(req_addr) >= session_first && 20'(req_addr) < session_end));

    pulse_in_session :
    assert property (@(posedge i_clk)
      !check || !fuse_pulse ||
        (20'(fuse_addr) >= session_first && 20'(fuse_addr) < session_end));

    // Induction helpers
    // FUSE_END never passes the array and the size count saturates, so the
    // room check of the size pass cannot wrap
    sizes_bounded :
    assert property (@(posedge i_clk)
      !check || (session_first <= 20'(FUSE_BITS) && length <= 20'h1_0007));

    // FUSE_END and the sized bounds stay fixed from the size pass to the
    // end of the PROGRAM
    bounds_fixed :
    assert property (@(posedge i_clk)
      !check || u_dut.u_program.programming_r == sized && (!sized || (
        session_end == session_first + 20'd48 + length &&
        payload_end == session_first + 20'd32 + length &&
        20'(u_dut.u_program.token_limit_r) == session_first + 20'd23 + length &&
        session_end <= 20'(FUSE_BITS))));

    // The encoder offers the header at FUSE_END and later segments no lower
    // than the payload start
    encoder_cursor :
    assert property (@(posedge i_clk)
      !check || !taking || (
        (u_dut.u_program.u_encoder.phase_r != 2'd0 || cursor == session_first) &&
        (u_dut.u_program.u_encoder.phase_r != 2'd1 ||
         (cursor >= session_first + 20'd32 && cursor <= payload_end))));

    // A held segment lies in the session with its bits inside its length, and
    // a retry fuse inside the segment
    segment_in_session :
    assert property (@(posedge i_clk)
      !check || !taking || !u_dut.u_program.seg_valid_r || (
        seg_first >= session_first && seg_end <= session_end &&
        u_dut.u_program.seg_mask_r == u_dut.u_program.segment_mask(u_dut.u_program.seg_len_r) &&
        (u_dut.u_program.seg_bits_r & ~u_dut.u_program.seg_mask_r) == '0));

    retry_in_segment :
    assert property (@(posedge i_clk)
      !check || !(u_dut.state_r inside {5'd21, 5'd22}) || (
        u_dut.u_program.seg_valid_r && retry_addr >= seg_first && retry_addr < seg_end));

    // The sequencer holds the address of a pulse until the next request
    sequencer_address :
    assert property (@(posedge i_clk)
      !check || !pulse_held ||
        (20'(fuse_addr) >= session_first && 20'(fuse_addr) < session_end));
  end

  // ---------------------------------------------------------------------------
  // Autoload time
  // ---------------------------------------------------------------------------
  if (CHECK == CHECK_AUTOLOAD) begin : gen_autoload
    localparam int CYCLES_W = $clog2(AUTOLOAD_BOUND + 1);

    logic [CYCLES_W-1:0] cycles_r;
    logic                loaded_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cycles_r <= '0;
        loaded_r <= 1'b0;
      end else if (repair_valid) begin
        loaded_r <= 1'b1;
      end else if (!loaded_r && cycles_r != CYCLES_W'(AUTOLOAD_BOUND)) begin
        cycles_r <= cycles_r + 1'b1;
      end
    end

    // cycles_r counts the cycles since the reset ended in which the autoload ran
    autoload_ends :
    assert property (@(posedge i_clk)
      !check || loaded_r || repair_valid || cycles_r < CYCLES_W'(AUTOLOAD_BOUND));
  end

endmodule
