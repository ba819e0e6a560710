// =============================================================================
// zmb_flash_model.sv: pin-level NOR flash macro model
// =============================================================================

module zmb_flash_model
  import zmb_pkg::*;
  import zmb_flash_pkg::*;
#(
    parameter int SECTOR_BITS = 6,
    parameter int ROW_BITS    = 7,
    parameter int COL_BITS    = 4,
    parameter int T_ACC       = 2,
    parameter int T_HV        = 2,
    parameter int MACRO_ID    = 0
) (
    input  logic              i_clk,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [DATA_W-1:0] i_wdata,
    input  logic              i_read,
    input  logic [       1:0] i_margin,
    input  logic              i_prog,
    input  logic              i_erase,
    input  logic              i_erase_mass,
    input  logic              i_suspend,
    output logic [DATA_W-1:0] o_rdata,
    output logic              o_busy
);

  localparam int WORD_BITS = SECTOR_BITS + ROW_BITS + COL_BITS;

  initial begin
    if (T_ACC < 2) $fatal(1, "zmb_flash_model: T_ACC must be at least 2");
    if (T_HV < 1) $fatal(1, "zmb_flash_model: T_HV must be at least 1");
    if (MACRO_ID < 0 || MACRO_ID >= MAX_MACROS) $fatal(1, "zmb_flash_model: MACRO_ID out of range");
  end

  // ---------------------------------------------------------------------------
  // Cell array
  // ---------------------------------------------------------------------------
  zmb_flash_array cells;

  initial begin
    cells = new(MACRO_ID, SECTOR_BITS, ROW_BITS, COL_BITS);
    flash_macros[MACRO_ID] = cells;
  end

  // ---------------------------------------------------------------------------
  // Pin decode
  // ---------------------------------------------------------------------------
  // Strobes at X count as low for function and as a violation once armed
  logic read;
  logic prog;
  logic erase;
  logic suspend;
  logic erase_active;
  logic pulse_active;

  assign read         = (i_read === 1'b1);
  assign prog         = (i_prog === 1'b1);
  assign erase        = (i_erase === 1'b1);
  assign suspend      = (i_suspend === 1'b1);
  assign erase_active = erase && !suspend;
  assign pulse_active = prog || erase_active;

  // ---------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------
  // Recovery starts in the first cycle after a strobe falls or a suspend
  // rises, also for an erase lowered while parked
  logic prog_r;
  logic erase_r;
  logic suspend_r;
  logic recovery_start;
  int   recovery_r;
  logic stuck_r;

  initial begin
    recovery_r = 0;
    stuck_r    = 1'b0;
  end

  assign recovery_start = (prog_r && !prog) || (erase_r && !erase) || (erase_r && erase && suspend && !suspend_r);
  // Busy stays low until the first edge with the checks armed, so that a
  // strobe drawn at random before reset does not hold a busy in the design.
  logic pins_armed;

  initial pins_armed = 1'b0;

  assign o_busy = pins_armed && (pulse_active || recovery_start || (recovery_r != 0) || stuck_r);

  always @(posedge i_clk) begin
    pins_armed <= cells.checks_armed;
    if (!cells.checks_armed) recovery_r <= 0;
    else if (recovery_start) recovery_r <= T_HV - 1;
    else if (recovery_r != 0) recovery_r <= recovery_r - 1;
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic                         read_r;
  logic                         erase_active_r;
  logic                         busy_r;
  logic                         armed_r;
  logic            [ADDR_W-1:0] erase_addr_r;
  logic            [ADDR_W-1:0] addr_r;
  logic            [DATA_W-1:0] wdata_r;
  logic            [       1:0] margin_r;
  logic                         erase_mass_r;
  int                           access_age_r;
  longint unsigned              cycle_r;

  initial begin
    read_r         = 1'b0;
    prog_r         = 1'b0;
    erase_r        = 1'b0;
    suspend_r      = 1'b0;
    erase_active_r = 1'b0;
    busy_r         = 1'b0;
    armed_r        = 1'b0;
    erase_addr_r   = '0;
    access_age_r   = -1;
    cycle_r        = 0;
  end

  // ---------------------------------------------------------------------------
  // Read access
  // ---------------------------------------------------------------------------
  logic access_start;
  logic access_continue;

  assign access_start    = read && (!read_r || access_age_r == T_ACC - 1);
  assign access_continue = read && read_r && access_age_r >= 0 && access_age_r < T_ACC - 1;

  addr_t           access_addr_r;
  margin_e         access_margin_r;
  longint unsigned access_start_r;

  // ---------------------------------------------------------------------------
  // Cycle processing
  // ---------------------------------------------------------------------------
  // Every decision below uses the pin values of the cycle that ends at this
  // edge, so the pins must be driven from flops or nonblocking assignments.
  int unsigned     prog_cycles_r;
  int unsigned     erase_cycles_r;

  initial begin
    prog_cycles_r  = 0;
    erase_cycles_r = 0;
    o_rdata        = 'x;
  end

  always @(posedge i_clk) begin
    automatic longint unsigned this_cycle = cycle_r;
    automatic int              age = -1;

    cells.cycle = this_cycle + 1;

    // Pins are ignored until the testbench arms the checks, because a design
    // that starts from random state drives arbitrary values before its reset.
    if (!cells.checks_armed) begin
      read_r         <= 1'b0;
      prog_r         <= 1'b0;
      erase_r        <= 1'b0;
      suspend_r      <= 1'b0;
      erase_active_r <= 1'b0;
      busy_r         <= 1'b0;
      armed_r        <= 1'b0;
      access_age_r   <= -1;
      prog_cycles_r  <= 0;
      erase_cycles_r <= 0;
      stuck_r        <= cells.busy_stuck;
      addr_r         <= i_addr;
      wdata_r        <= i_wdata;
      margin_r       <= i_margin;
      erase_mass_r   <= i_erase_mass;
      cycle_r        <= this_cycle + 1;
      if (cells.idle_x) o_rdata <= 'x;
      else o_rdata <= DATA_W'({$urandom(), $urandom(), $urandom()});
    end else begin
      // read timing
      if (access_start) begin
        age = 0;
        access_addr_r   <= i_addr;
        access_margin_r <= margin_e'(i_margin);
        access_start_r  <= this_cycle;
      end else if (access_continue) begin
        age = access_age_r + 1;
      end

      // A reset may cut a read short, so this is only a warning; the access
      // is abandoned and its data never becomes valid (T_ACC above 2).
      if (!read && read_r && access_age_r >= 0 && access_age_r < T_ACC - 1)
        $warning("flash model %0d: read lowered before the end of the access", MACRO_ID);

      if (age == T_ACC - 2) begin
        if (access_start)
          o_rdata <= cells.read_access(i_addr, margin_e'(i_margin), this_cycle, T_ACC);
        else o_rdata <= cells.read_access(access_addr_r, access_margin_r, access_start_r, T_ACC);
      end else if (cells.idle_x) begin
        o_rdata <= 'x;
      end else begin
        o_rdata <= DATA_W'({$urandom(), $urandom(), $urandom()});
      end

      // program pulse
      if (prog && !prog_r) cells.program_begin(i_addr, i_wdata, this_cycle);
      if (!prog && prog_r) begin
        cells.program_end(prog_cycles_r, this_cycle - 1);
        prog_cycles_r <= 0;
      end else if (prog) begin
        prog_cycles_r <= (prog_r ? prog_cycles_r : 0) + 1;
      end

      // erase pulse, split by suspend
      if (erase && !erase_r) begin
        erase_addr_r <= i_addr;
        cells.erase_begin(i_addr, i_erase_mass === 1'b1, this_cycle);
      end
      if (erase_active_r && !erase_active) cells.erase_segment(erase_cycles_r, this_cycle - 1);
      if (erase_active_r && erase && suspend) cells.erase_suspended();
      if (!erase && erase_r) cells.erase_end(this_cycle - 1);
      if (erase_active) erase_cycles_r <= (erase_active_r ? erase_cycles_r : 0) + 1;
      else erase_cycles_r <= 0;

      // recovery time
      if (o_busy && !pulse_active) cells.recovery_cycles++;

      // stuck-busy fault, armed for the next program fall
      if (!prog && prog_r && cells.stuck_busy_after_program) begin
        cells.busy_stuck               = 1'b1;
        cells.stuck_busy_after_program = 1'b0;
      end
      stuck_r        <= cells.busy_stuck;

      read_r         <= read;
      prog_r         <= prog;
      erase_r        <= erase;
      suspend_r      <= suspend;
      erase_active_r <= erase_active;
      busy_r         <= o_busy;
      access_age_r   <= age;
      addr_r         <= i_addr;
      wdata_r        <= i_wdata;
      margin_r       <= i_margin;
      erase_mass_r   <= i_erase_mass;
      cycle_r        <= this_cycle + 1;
      if (!$isunknown({i_read, i_prog, i_erase, i_suspend})) armed_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol checks
  // ---------------------------------------------------------------------------
  logic address_valid;
  assign address_valid = (i_addr >> WORD_BITS) == 0;

  default clocking protocol_clock @(posedge i_clk);
  endclocking

  default disable iff (!armed_r);

  // one operation outstanding
  one_pulse :
  assert property (!(prog && erase))
  else cells.violation("prog and erase high together");

  read_while_busy :
  assert property (!(read && o_busy))
  else cells.violation("read high during a pulse or its recovery");

  // starts and releases after busy low
  read_start_after_busy :
  assert property (access_start |-> !busy_r)
  else cells.violation("read started with busy high in the cycle before");

  prog_rise_after_busy :
  assert property ((prog && !prog_r) |-> !busy_r)
  else cells.violation("prog raised with busy high in the cycle before");

  erase_rise_after_busy :
  assert property ((erase && !erase_r) |-> !busy_r)
  else cells.violation("erase raised with busy high in the cycle before");

  suspend_fall_after_busy :
  assert property ((!suspend && suspend_r) |-> !busy_r)
  else cells.violation("suspend lowered with busy high in the cycle before");

  resume_at_erase_address :
  assert property ((erase && erase_r && !suspend && suspend_r) |-> i_addr === erase_addr_r)
  else cells.violation($sformatf("erase resumed at 0x%05h, not at 0x%05h", i_addr, erase_addr_r));

  // stable pins
  access_stable :
  assert property (access_continue |-> i_addr === addr_r && i_margin === margin_r)
  else cells.violation("addr or margin changed during a read access");

  access_wdata_stable :
  assert property (access_continue |-> i_wdata === wdata_r)
  else cells.violation("wdata changed during a read access");

  // A pulse or its recovery holds the pins, also across reset and a stuck busy
  stable_after_busy :
  assert property (busy_r |-> i_addr === addr_r && i_wdata === wdata_r && i_margin === margin_r)
  else cells.violation("addr, wdata or margin changed after a busy cycle");

  program_stable :
  assert property ((prog && prog_r) |-> i_addr === addr_r && i_wdata === wdata_r && i_margin === margin_r)
  else cells.violation("addr, wdata or margin changed during a program pulse");

  erase_stable :
  assert property ((erase_active && erase_active_r) |-> i_addr === addr_r && i_margin === margin_r)
  else cells.violation("addr or margin changed during an erase pulse");

  erase_mass_stable :
  assert property ((erase && erase_r) |-> i_erase_mass === erase_mass_r)
  else cells.violation("erase_mass changed while erase is high");

  // pins in range and known
  address_in_range :
  assert property ((access_start || (prog && !prog_r) || (erase && !erase_r)) |-> address_valid)
  else cells.violation($sformatf("address 0x%05h outside the macro", i_addr));

  strobes_known :
  assert property (!$isunknown({i_read, i_prog, i_erase, i_suspend}))
  else cells.violation("read, prog, erase or suspend is X or Z");

endmodule
