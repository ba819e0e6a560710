// =============================================================================
// tb_func_arbiter_stub.sv: test channel stand-in for one macro
// =============================================================================

module tb_func_arbiter_stub
  import zmb_pkg::*;
  import tb_func_arbiter_pkg::*;
#(
    parameter int MACRO       = 0,
    parameter int T_ACC       = 2,
    parameter int WORD_BITS   = 7,
    parameter int OFFSET_BITS = 5
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_link_rst_n,
    input  int         i_mode,
    input  logic       i_preempt,
    input  flash_rsp_t i_flash,
    output flash_req_t o_flash,
    output logic       o_yield,
    output int         o_activity,
    output int         o_pulse_left,
    output logic       o_pulse_erase,
    output int         o_splits,
    output int         o_last_cycle_preempts
);

  typedef enum int {
    PHASE_IDLE,
    PHASE_READ,
    PHASE_PULSE,
    PHASE_SPLIT
  } phase_e;

  // A wrapper needs a new command after a link reset, which takes far longer
  localparam int LINK_RESET_GAP = 4;

  localparam addr_t WORD_MASK = addr_t'((1 << WORD_BITS) - 1);
  localparam addr_t SECTOR_MASK = WORD_MASK & ~addr_t'((1 << OFFSET_BITS) - 1);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  flash_req_t pins_r;
  logic       yield_r;
  phase_e     phase_r;
  logic       erase_op_r;
  int         pulse_left_r;
  int         position_r;
  int         reads_left_r;
  int         gap_r;
  int         park_after_r;
  int         splits_r;
  int         last_cycle_preempts_r;

  assign o_flash               = pins_r;
  assign o_yield               = yield_r;
  assign o_pulse_left          = (phase_r == PHASE_PULSE) ? pulse_left_r : 0;
  assign o_pulse_erase         = erase_op_r;
  assign o_splits              = splits_r;
  assign o_last_cycle_preempts = last_cycle_preempts_r;

  always_comb begin
    case (phase_r)
      PHASE_READ:  o_activity = ACT_READ;
      PHASE_PULSE: o_activity = erase_op_r ? ACT_ERASE : ACT_PROGRAM;
      PHASE_SPLIT: o_activity = erase_op_r ? ACT_PARKED : ACT_SPLIT;
      default:     o_activity = yield_r ? ACT_YIELDED : ACT_OWNED;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Op choice
  // ---------------------------------------------------------------------------
  function automatic int pick_op(int mode);
    case (mode)
      MODE_READ:    return MODE_READ;
      MODE_PROGRAM: return ($urandom_range(3) == 0) ? MODE_READ : MODE_PROGRAM;
      MODE_ERASE:   return ($urandom_range(3) == 0) ? MODE_READ : MODE_ERASE;
      MODE_PARKED:  return MODE_ERASE;
      MODE_MIXED:   return MODE_READ + $urandom_range(2);
      default:      return MODE_IDLE;
    endcase
  endfunction

  // A parked stub suspends its erase by itself and resumes only in another mode
  function automatic logic hold_split(int mode);
    return mode == MODE_PARKED;
  endfunction

  task automatic start_op(int op);
    case (op)
      MODE_READ: begin
        pins_r.read   <= 1'b1;
        pins_r.addr   <= addr_t'($urandom) & WORD_MASK;
        pins_r.margin <= margin_e'($urandom_range(3));
        reads_left_r  <= 1 + $urandom_range(3);
        position_r    <= 0;
        phase_r       <= PHASE_READ;
      end
      MODE_PROGRAM: begin
        pins_r.prog  <= 1'b1;
        pins_r.addr  <= addr_t'($urandom) & WORD_MASK;
        pins_r.wdata <= data_t'({$urandom, $urandom, $urandom});
        erase_op_r   <= 1'b0;
        pulse_left_r <= 2 + $urandom_range(10);
        phase_r      <= PHASE_PULSE;
      end
      default: begin
        pins_r.erase      <= 1'b1;
        pins_r.erase_mass <= ($urandom_range(7) == 0);
        pins_r.addr       <= addr_t'($urandom) & SECTOR_MASK;
        erase_op_r        <= 1'b1;
        pulse_left_r      <= 6 + $urandom_range(30);
        park_after_r      <= 1 + $urandom_range(4);
        phase_r           <= PHASE_PULSE;
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Sequencer side of the handshake
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n || !i_link_rst_n) begin
      // Strobes drop and the grant is given at once; the rest waits for busy
      // low as a real reset does
      pins_r.read       <= 1'b0;
      pins_r.prog       <= 1'b0;
      pins_r.erase      <= 1'b0;
      pins_r.erase_mass <= 1'b0;
      yield_r           <= 1'b1;
      if (!i_flash.busy) begin
        pins_r.suspend <= 1'b0;
        pins_r.addr    <= '0;
        pins_r.wdata   <= '0;
        pins_r.margin  <= MARGIN_NORMAL;
      end
      phase_r               <= PHASE_IDLE;
      erase_op_r            <= 1'b0;
      pulse_left_r          <= 0;
      position_r            <= 0;
      reads_left_r          <= 0;
      gap_r                 <= i_rst_n ? LINK_RESET_GAP : 0;
      park_after_r          <= 0;
      splits_r              <= 0;
      last_cycle_preempts_r <= 0;
    end else begin
      case (phase_r)
        PHASE_IDLE: begin
          if (gap_r > 0) begin
            gap_r <= gap_r - 1;
          end
          // Suspend left from an erase that a link reset ended
          if (pins_r.suspend && !pins_r.erase && !i_flash.busy) begin
            pins_r.suspend <= 1'b0;
          end
          if (i_preempt) begin
            yield_r <= 1'b1;
          end else if (gap_r == 0 && !i_flash.busy && i_mode != MODE_IDLE) begin
            yield_r <= 1'b0;
            start_op(pick_op(i_mode));
          end else if (!yield_r && (i_mode == MODE_IDLE || $urandom_range(7) == 0)) begin
            yield_r <= 1'b1;
          end else if (yield_r && i_mode != MODE_IDLE && $urandom_range(15) == 0) begin
            yield_r <= 1'b0;
          end
        end

        PHASE_READ: begin
          if (position_r == T_ACC - 1) begin
            if (i_flash.rdata !== word_content(MACRO, pins_r.addr, pins_r.margin)) begin
              $fatal(1, "TEST FAILED: stub %0d read data %h at %h", MACRO, i_flash.rdata,
                     pins_r.addr);
            end
            if (i_preempt || reads_left_r == 1) begin
              pins_r.read <= 1'b0;
              yield_r     <= i_preempt;
              gap_r       <= $urandom_range(6);
              phase_r     <= PHASE_IDLE;
            end else begin
              pins_r.addr   <= addr_t'($urandom) & WORD_MASK;
              pins_r.margin <= margin_e'($urandom_range(3));
              reads_left_r  <= reads_left_r - 1;
              position_r    <= 0;
            end
          end else begin
            position_r <= position_r + 1;
          end
        end

        PHASE_PULSE: begin
          if (park_after_r > 0) begin
            park_after_r <= park_after_r - 1;
          end
          if (pulse_left_r == 1) begin
            // A preempt in the final pulse cycle ends the pulse normally
            pins_r.prog       <= 1'b0;
            pins_r.erase      <= 1'b0;
            pins_r.erase_mass <= 1'b0;
            pulse_left_r      <= 0;
            gap_r             <= $urandom_range(6);
            phase_r           <= PHASE_IDLE;
            if (i_preempt) begin
              yield_r               <= 1'b1;
              last_cycle_preempts_r <= last_cycle_preempts_r + 1;
            end
          end else begin
            pulse_left_r <= pulse_left_r - 1;
            if (i_preempt || (erase_op_r && hold_split(i_mode) && park_after_r == 1)) begin
              if (erase_op_r) begin
                pins_r.suspend <= 1'b1;
              end else begin
                pins_r.prog <= 1'b0;
              end
              yield_r  <= 1'b1;
              splits_r <= splits_r + 1;
              phase_r  <= PHASE_SPLIT;
            end
          end
        end

        PHASE_SPLIT: begin
          if (!i_preempt && !i_flash.busy && !hold_split(i_mode) && $urandom_range(3) != 0) begin
            yield_r <= 1'b0;
            if (erase_op_r) begin
              pins_r.suspend <= 1'b0;
            end else begin
              pins_r.prog <= 1'b1;
            end
            phase_r <= PHASE_PULSE;
          end
        end

        default: phase_r <= PHASE_IDLE;
      endcase
    end
  end

endmodule
