// =============================================================================
// zmb_fuse_sequencer.sv: eFuse macro pin timing and busy watchdog
// =============================================================================

module zmb_fuse_sequencer
  import zmb_repair_pkg::*;
#(
    parameter int FUSE_BITS      = 2048,
    parameter int T_FUSE_ACC     = 4,
    parameter int WATCHDOG_LIMIT = 1024
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_req_valid,
    output logic       o_req_ready,
    input  fuse_op_e   i_req_op,
    input  fuse_addr_t i_req_addr,
    input  logic       i_req_margin,
    output logic       o_done,
    output fuse_word_t o_rdata,
    output logic       o_timeout,
    input  width_t     i_pulse_width,
    input  width_t     i_prog_setup,
    input  width_t     i_prog_hold,
    output logic       o_prog_on,
    output fuse_addr_t o_fuse_addr,
    output logic       o_fuse_read,
    output logic       o_fuse_margin,
    input  fuse_word_t i_fuse_rdata,
    output logic       o_fuse_prog_en,
    output logic       o_fuse_pulse,
    input  logic       i_fuse_busy
);

  // ---------------------------------------------------------------------------
  // Parameters and types
  // ---------------------------------------------------------------------------
  localparam int QUIET_W = $clog2(T_FUSE_ACC + 1);
  localparam int WATCHDOG_W = $clog2(WATCHDOG_LIMIT + 1);
  localparam int WORD_LSB_W = $clog2(FUSE_WORD_W);

  localparam logic [QUIET_W-1:0] QUIET_CYCLES = QUIET_W'(T_FUSE_ACC);
  localparam width_t ACCESS_LAST = width_t'(T_FUSE_ACC - 1);
  localparam logic [WATCHDOG_W-1:0] WATCHDOG_LAST = WATCHDOG_W'(WATCHDOG_LIMIT - 1);

  typedef enum logic [2:0] {
    S_IDLE       = 3'd0,
    S_READ_WAIT  = 3'd1,
    S_ACCESS     = 3'd2,
    S_SETUP      = 3'd3,
    S_PULSE_WAIT = 3'd4,
    S_PULSE      = 3'd5,
    S_RECOVERY   = 3'd6,
    S_HOLD       = 3'd7
  } state_e;

  // A width of 0 runs as 1 cycle
  function automatic width_t last_cycle(width_t cycles);
    return (cycles == '0) ? '0 : cycles - 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  state_e                      state_r;
  state_e                      state_nxt;
  width_t                      count_r;
  width_t                      count_nxt;
  width_t                      hold_r;
  width_t                      hold_nxt;
  logic       [WATCHDOG_W-1:0] watchdog_r;
  logic       [WATCHDOG_W-1:0] watchdog_nxt;
  logic       [   QUIET_W-1:0] quiet_r;
  logic       [   QUIET_W-1:0] quiet_nxt;
  logic                        read_r;
  logic                        read_nxt;
  logic                        pulse_r;
  logic                        pulse_nxt;
  logic                        prog_en_r;
  logic                        prog_en_nxt;
  logic                        done_r;
  logic                        done_nxt;
  logic                        timeout_r;
  logic                        timeout_nxt;
  logic                        read_done_r;
  logic                        read_done_nxt;
  fuse_addr_t                  addr_r;
  fuse_addr_t                  addr_nxt;
  logic                        margin_r;
  logic                        margin_nxt;

  // ---------------------------------------------------------------------------
  // Busy waits and watchdog
  // ---------------------------------------------------------------------------
  logic                        take;
  logic                        recovery_end;
  logic                        setup_done;
  logic                        wait_read;
  logic                        wait_pulse;
  logic                        waiting;
  logic                        expired;

  // A pulse ends in the cycle that first sees busy low, and the next request
  // is taken in that cycle, so that its strobe follows at once
  assign recovery_end = (state_r == S_RECOVERY) && !i_fuse_busy;
  assign o_req_ready = ((state_r == S_IDLE) && (quiet_r == '0)) || recovery_end;
  assign take = i_req_valid && o_req_ready;
  assign setup_done = (state_r == S_SETUP) && (count_r == '0);

  // A pulse request with the enable already high skips the setup, because the
  // enable only rises through a pulse request that waited the setup
  assign wait_read = (state_r == S_READ_WAIT) || (take && i_req_op == FUSE_READ);
  assign wait_pulse = (state_r == S_PULSE_WAIT) || setup_done ||
      (take && i_req_op == FUSE_PULSE && prog_en_r);
  assign waiting = wait_read || wait_pulse || (state_r == S_RECOVERY);
  assign expired = waiting && i_fuse_busy && (watchdog_r == WATCHDOG_LAST);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt     = state_r;
    count_nxt     = count_r;
    hold_nxt      = (hold_r != '0) ? hold_r - 1'b1 : hold_r;
    watchdog_nxt  = (waiting && i_fuse_busy) ? watchdog_r + 1'b1 : '0;
    quiet_nxt     = (quiet_r != '0) ? quiet_r - 1'b1 : quiet_r;
    read_nxt      = 1'b0;
    pulse_nxt     = pulse_r;
    prog_en_nxt   = prog_en_r;
    done_nxt      = 1'b0;
    timeout_nxt   = 1'b0;
    read_done_nxt = 1'b0;
    addr_nxt      = addr_r;
    margin_nxt    = margin_r;

    // request
    if (take) begin
      margin_nxt = 1'b0;
      case (i_req_op)
        FUSE_READ: begin
          addr_nxt   = {i_req_addr[FUSE_ADDR_W-1:WORD_LSB_W], WORD_LSB_W'(0)};
          margin_nxt = i_req_margin;
          state_nxt  = S_READ_WAIT;
        end
        FUSE_PULSE: begin
          addr_nxt = i_req_addr;
          if (prog_en_r) begin
            state_nxt = S_PULSE_WAIT;
          end else begin
            prog_en_nxt = 1'b1;
            count_nxt   = last_cycle(i_prog_setup);
            state_nxt   = S_SETUP;
          end
        end
        // PROG_OFF, and an unknown code as the safe way out
        default: begin
          state_nxt = S_HOLD;
        end
      endcase
    end

    // waits and timed steps
    case (state_r)
      S_ACCESS: begin
        if (count_r == '0) begin
          done_nxt      = 1'b1;
          read_done_nxt = 1'b1;
          state_nxt     = S_IDLE;
        end else begin
          count_nxt = count_r - 1'b1;
        end
      end
      S_SETUP: begin
        if (count_r != '0) begin
          count_nxt = count_r - 1'b1;
        end
      end
      S_PULSE: begin
        if (count_r == '0) begin
          pulse_nxt = 1'b0;
          hold_nxt  = last_cycle(i_prog_hold) + 1'b1;
          state_nxt = S_RECOVERY;
        end else begin
          count_nxt = count_r - 1'b1;
        end
      end
      S_RECOVERY: begin
        if (!i_fuse_busy && !take) begin
          state_nxt = S_IDLE;
        end
      end
      default: begin
      end
    endcase

    // strobes once busy is low
    if (wait_read && !i_fuse_busy) begin
      read_nxt  = 1'b1;
      count_nxt = ACCESS_LAST;
      state_nxt = S_ACCESS;
    end
    if (wait_pulse && !i_fuse_busy) begin
      pulse_nxt = 1'b1;
      count_nxt = last_cycle(i_pulse_width);
      state_nxt = S_PULSE;
    end else if (setup_done) begin
      state_nxt = S_PULSE_WAIT;
    end

    // The enable falls with o_done, so a pulse request taken in that cycle
    // sees it low and waits a full setup
    if (state_nxt == S_HOLD && (!prog_en_r || hold_r <= 1)) begin
      prog_en_nxt = 1'b0;
      done_nxt    = 1'b1;
      state_nxt   = S_IDLE;
    end

    if (expired) begin
      watchdog_nxt = '0;
      read_nxt     = 1'b0;
      pulse_nxt    = 1'b0;
      prog_en_nxt  = 1'b0;
      done_nxt     = 1'b1;
      timeout_nxt  = 1'b1;
      state_nxt    = S_IDLE;
    end
  end

  // An access cut by a reset may still run in the macro, so no strobe is
  // given in the first T_FUSE_ACC cycles after a reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= S_IDLE;
      count_r     <= '0;
      hold_r      <= '0;
      watchdog_r  <= '0;
      quiet_r     <= QUIET_CYCLES;
      read_r      <= 1'b0;
      pulse_r     <= 1'b0;
      prog_en_r   <= 1'b0;
      done_r      <= 1'b0;
      timeout_r   <= 1'b0;
      read_done_r <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      count_r     <= count_nxt;
      hold_r      <= hold_nxt;
      watchdog_r  <= watchdog_nxt;
      quiet_r     <= quiet_nxt;
      read_r      <= read_nxt;
      pulse_r     <= pulse_nxt;
      prog_en_r   <= prog_en_nxt;
      done_r      <= done_nxt;
      timeout_r   <= timeout_nxt;
      read_done_r <= read_done_nxt;
    end
  end

  // Address and margin have no reset, so that a reset never changes them
  // under an access that the macro still runs
  always_ff @(posedge i_clk) begin
    addr_r   <= addr_nxt;
    margin_r <= margin_nxt;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The block reset ends a pulse and the enable in its first cycle
  assign o_fuse_addr    = addr_r;
  assign o_fuse_margin  = margin_r;
  assign o_fuse_read    = read_r && i_rst_n;
  assign o_fuse_pulse   = pulse_r && i_rst_n;
  assign o_fuse_prog_en = prog_en_r && i_rst_n;
  assign o_prog_on      = o_fuse_prog_en;
  assign o_done         = done_r || recovery_end;
  assign o_timeout      = timeout_r;
  assign o_rdata        = read_done_r ? i_fuse_rdata : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    if (WATCHDOG_LIMIT < 2) $error("zmb_fuse_sequencer: WATCHDOG_LIMIT must be at least 2");
    if (T_FUSE_ACC < 1) $error("zmb_fuse_sequencer: T_FUSE_ACC must be at least 1");
  end

  a_request_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take |-> i_req_op inside {FUSE_READ, FUSE_PULSE, FUSE_PROG_OFF});

  a_request_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take && i_req_op != FUSE_PROG_OFF |-> 32'(addr_nxt) < FUSE_BITS);

  a_pin_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fuse_read || o_fuse_pulse |-> 32'(o_fuse_addr) < FUSE_BITS);

  a_read_at_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fuse_read |-> o_fuse_addr[WORD_LSB_W-1:0] == '0);

  a_read_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fuse_read |=> (!o_fuse_read) [* T_FUSE_ACC]);

  // verilog_format: off
  a_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == S_ACCESS |=> $stable(addr_r) && $stable(margin_r));
  // verilog_format: on

  a_pulse_with_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fuse_pulse |-> o_fuse_prog_en);

  a_pulse_address_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pulse_r |=> !pulse_r || $stable(addr_r));

  a_one_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_r && pulse_r));

  a_read_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_fuse_busy || !read_nxt);

  a_pulse_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_fuse_busy || pulse_r || !pulse_nxt);

  a_enable_after_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   prog_en_r && !prog_en_nxt |-> hold_r <= 1 || expired);

  a_done_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_req_ready);

  a_timeout_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_timeout |-> o_done && !o_fuse_prog_en);

  a_watchdog_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watchdog_r <= WATCHDOG_LAST);

endmodule
