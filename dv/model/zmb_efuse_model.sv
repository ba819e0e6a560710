// =============================================================================
// zmb_efuse_model.sv: pin-level eFuse macro model with fault injection
// =============================================================================

module zmb_efuse_model
  import zmb_efuse_pkg::*;
#(
    parameter int FUSE_BITS   = 2048,
    parameter int T_FUSE_ACC  = 4,
    parameter int T_FUSE_REC  = 4,
    parameter int T_SETUP_MIN = 4,
    parameter int T_HOLD_MIN  = 4,
    parameter int PULSE_MIN   = 4
) (
    input  logic        i_clk,
    input  logic [15:0] i_addr,
    input  logic        i_read,
    input  logic        i_margin,
    output logic [31:0] o_rdata,
    input  logic        i_prog_en,
    input  logic        i_pulse,
    output logic        o_busy
);

  localparam int WORD_BITS = 32;
  localparam int NEVER = 1 << 30;

  initial begin
    if (FUSE_BITS < 1 || FUSE_BITS > 65536) $fatal(1, "zmb_efuse_model: FUSE_BITS out of range");
    if (T_FUSE_ACC < 1) $fatal(1, "zmb_efuse_model: T_FUSE_ACC must be at least 1");
    if (T_FUSE_REC < 0) $fatal(1, "zmb_efuse_model: T_FUSE_REC must not be negative");
  end

  // ---------------------------------------------------------------------------
  // Fuse array
  // ---------------------------------------------------------------------------
  // The array has no reset: it is set up once here and then changed only by
  // pulses and by the tasks below, so it survives every reset of the design.
  int          pulses           [FUSE_BITS];
  bit          preloaded        [FUSE_BITS];
  fuse_fault_e fault            [FUSE_BITS];
  int          fault_pulses     [FUSE_BITS];

  // Pulse record for scoreboards: every pulse in order, cut ones included
  int          pulse_log        [        $];
  int          pulse_total;
  int          last_pulse_addr;
  int          last_pulse_width;
  bit          last_pulse_cut;
  event        pulse_ended;

  // Protocol errors, and pulses or recoveries cut by a program enable fall.
  // A test of the checks themselves sets errors_expected, which prints each
  // error instead of failing the run.
  int          errors;
  int          aborts;
  bit          errors_expected;

  // Test knobs
  bit          stuck_busy;
  int          recovery_cycles;

  initial begin
    for (int fuse = 0; fuse < FUSE_BITS; fuse++) begin
      pulses[fuse]       = 0;
      preloaded[fuse]    = 1'b0;
      fault[fuse]        = NO_FAULT;
      fault_pulses[fuse] = 0;
    end
    pulse_total      = 0;
    last_pulse_addr  = -1;
    last_pulse_width = 0;
    last_pulse_cut   = 1'b0;
    errors           = 0;
    aborts           = 0;
    errors_expected  = 1'b0;
    stuck_busy       = 1'b0;
    recovery_cycles  = T_FUSE_REC;
  end

  // ---------------------------------------------------------------------------
  // Test tasks
  // ---------------------------------------------------------------------------
  task automatic preload(input int fuse, input bit value);
    if (fuse < 0 || fuse >= FUSE_BITS) $fatal(1, "zmb_efuse_model: preload of fuse %0d", fuse);
    preloaded[fuse] = value;
  endtask

  // A WEAK or MARGIN_WEAK fuse needs n pulses (0 counts as 1), and a FLAKY
  // fuse settles at 1 after n pulses (0 never)
  task automatic inject(input int fuse, input fuse_fault_e kind, input int n = 0);
    if (fuse < 0 || fuse >= FUSE_BITS) $fatal(1, "zmb_efuse_model: inject at fuse %0d", fuse);
    fault[fuse]        = kind;
    fault_pulses[fuse] = n;
  endtask

  // Fresh array and pulse record, as a new part
  task automatic clear_all();
    for (int fuse = 0; fuse < FUSE_BITS; fuse++) begin
      pulses[fuse]       = 0;
      preloaded[fuse]    = 1'b0;
      fault[fuse]        = NO_FAULT;
      fault_pulses[fuse] = 0;
    end
    pulse_log.delete();
    pulse_total = 0;
  endtask

  task automatic set_stuck_busy(input bit value);
    stuck_busy = value;
  endtask

  task automatic set_recovery(input int cycles);
    recovery_cycles = cycles;
  endtask

  function automatic int pulse_count(input int fuse);
    return (fuse >= 0 && fuse < FUSE_BITS) ? pulses[fuse] : 0;
  endfunction

  function automatic int total_pulses();
    return pulse_total;
  endfunction

  // ---------------------------------------------------------------------------
  // Fuse read
  // ---------------------------------------------------------------------------
  function automatic int needed(input int fuse);
    return (fault_pulses[fuse] < 1) ? 1 : fault_pulses[fuse];
  endfunction

  function automatic bit fuse_value(input int fuse, input bit margin, input bit draw);
    bit blown;
    if (fuse < 0 || fuse >= FUSE_BITS) return 1'b0;
    blown = preloaded[fuse] || pulses[fuse] >= 1;
    case (fault[fuse])
      PRE_BLOWN:   return 1'b1;
      UNBLOWABLE:  return 1'b0;
      WEAK:        return preloaded[fuse] || pulses[fuse] >= needed(fuse);
      MARGIN_WEAK: return margin ? (preloaded[fuse] || pulses[fuse] >= needed(fuse)) : blown;
      FLAKY: begin
        if (fault_pulses[fuse] > 0 && pulses[fuse] >= fault_pulses[fuse]) return 1'b1;
        if (margin || !draw) return 1'b0;
        return 1'($urandom());
      end
      default:     return blown;
    endcase
  endfunction

  // What a margin read gives now
  function automatic bit blown_state(input int fuse);
    return fuse_value(fuse, 1'b1, 1'b0);
  endfunction

  // Data before it is valid. A two-state simulator has no X, so it gets
  // random bits, which a design that samples early takes as wrong data.
  function automatic logic [WORD_BITS-1:0] invalid_word();
`ifdef VERILATOR
    return $urandom();
`else
    return 'x;
`endif
  endfunction

  function automatic logic [WORD_BITS-1:0] read_word(input logic [15:0] addr, input logic margin);
    logic [WORD_BITS-1:0] word;
    int                   first;
    if ($isunknown(addr) || $isunknown(margin)) return 'x;
    first = int'(addr) & ~(WORD_BITS - 1);
    for (int bit_index = 0; bit_index < WORD_BITS; bit_index++) begin
      word[bit_index] = fuse_value(first + bit_index, margin, 1'b1);
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Pin decode and busy
  // ---------------------------------------------------------------------------
  // Strobes at X count as low for function and as an error once armed
  logic read;
  logic pulse;
  logic prog_en;
  int   recovery_left_r;

  assign read    = (i_read === 1'b1);
  assign pulse   = (i_pulse === 1'b1);
  assign prog_en = (i_prog_en === 1'b1);
  assign o_busy  = pulse || (recovery_left_r > 0) || stuck_busy;

  // ---------------------------------------------------------------------------
  // Previous cycles
  // ---------------------------------------------------------------------------
  logic          pulse_r;
  logic          prog_en_r;
  logic          armed_r;
  logic   [15:0] strobe_addr_r;
  logic          strobe_margin_r;
  logic   [15:0] pulse_addr_r;
  int            pulse_width_r;
  logic          pulse_unpowered_r;
  // Cycles since the last strobe, 0 before the first
  int            since_strobe_r;
  // Enable-high cycles just before this one, and cycles since the last pulse
  int            enable_cycles_r;
  int            after_pulse_r;
  longint        cycle_r;

  initial begin
    recovery_left_r   = 0;
    pulse_r           = 1'b0;
    prog_en_r         = 1'b0;
    armed_r           = 1'b0;
    strobe_addr_r     = '0;
    strobe_margin_r   = 1'b0;
    pulse_addr_r      = '0;
    pulse_width_r     = 0;
    pulse_unpowered_r = 1'b0;
    since_strobe_r    = 0;
    enable_cycles_r   = 0;
    after_pulse_r     = NEVER;
    cycle_r           = 0;
    o_rdata           = invalid_word();
  end

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  task automatic protocol_error(input string what);
    errors++;
    if (errors_expected)
      $display("efuse model: expected protocol error: %s (cycle %0d)", what, cycle_r);
    else $error("efuse model: protocol error: %s (cycle %0d)", what, cycle_r);
  endtask

  task automatic abort_seen(input string what);
    aborts++;
    $warning("efuse model: %s (cycle %0d)", what, cycle_r);
  endtask

  // A pulse below PULSE_MIN cycles, or with the enable low in any of its
  // cycles, leaves its fuse as it was
  task automatic pulse_finished(input int fuse, input int width, input bit cut);
    pulse_log.push_back(fuse);
    last_pulse_addr  = fuse;
    last_pulse_width = width;
    last_pulse_cut   = cut;
    if (width >= PULSE_MIN && !pulse_unpowered_r && fuse < FUSE_BITS) begin
      pulses[fuse]++;
      pulse_total++;
    end
    ->pulse_ended;
  endtask

  function automatic bit address_bad(input logic [15:0] addr);
    return $isunknown(addr) || int'(addr) >= FUSE_BITS;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle processing
  // ---------------------------------------------------------------------------
  // Every decision uses the pin values of the cycle that ends at this edge,
  // so the pins must come from flops or nonblocking assignments.
  always @(posedge i_clk) begin
    automatic bit in_access = since_strobe_r >= 1 && since_strobe_r <= T_FUSE_ACC;

    // Before the design first drives its strobes, X is no error
    if (armed_r && $isunknown({i_read, i_pulse, i_prog_en}))
      protocol_error("read, pulse or program enable is X or Z");

    // read strobe
    if (read) begin
      if (pulse) protocol_error("read during a pulse");
      else if (o_busy) protocol_error("read while busy");
      if (in_access) protocol_error("read before the data of the last read was valid");
      if (address_bad(i_addr))
        protocol_error($sformatf("read address 0x%04h not below FUSE_BITS", i_addr));
      else if (i_addr[4:0] != 5'd0)
        protocol_error($sformatf("read address 0x%04h not a word start", i_addr));
      if ($isunknown(i_margin)) protocol_error("margin select is X or Z at a read");
    end else if (in_access && (i_addr !== strobe_addr_r || i_margin !== strobe_margin_r)) begin
      protocol_error("address or margin changed during a read access");
    end

    // read data, X until valid
    if (read) begin
      strobe_addr_r   <= i_addr;
      strobe_margin_r <= i_margin;
      since_strobe_r  <= 1;
      if (T_FUSE_ACC == 1) o_rdata <= read_word(i_addr, i_margin);
      else o_rdata <= invalid_word();
    end else begin
      if (since_strobe_r >= 1 && since_strobe_r < NEVER) since_strobe_r <= since_strobe_r + 1;
      if (T_FUSE_ACC > 1 && since_strobe_r == T_FUSE_ACC - 1)
        o_rdata <= read_word(strobe_addr_r, strobe_margin_r);
    end

    // program pulse
    if (pulse && !prog_en) protocol_error("pulse while program enable low");
    if (pulse && !pulse_r) begin
      if (prog_en && enable_cycles_r < T_SETUP_MIN)
        protocol_error($sformatf("pulse %0d cycles after program enable rose", enable_cycles_r));
      if (recovery_left_r > 0 || stuck_busy) protocol_error("pulse started while busy");
      if (in_access) protocol_error("pulse started before the data of the last read was valid");
      if (address_bad(i_addr))
        protocol_error($sformatf("pulse address 0x%04h not below FUSE_BITS", i_addr));
      pulse_addr_r  <= i_addr;
      pulse_width_r <= 1;
    end else if (pulse) begin
      if (i_addr !== pulse_addr_r) protocol_error("address changed during a pulse");
      pulse_addr_r  <= i_addr;
      pulse_width_r <= pulse_width_r + 1;
    end
    if (pulse) pulse_unpowered_r <= (pulse_r && pulse_unpowered_r) || !prog_en;

    // A block reset lowers the pulse and the enable together. The macro takes
    // that as an abort, so it is counted apart from the protocol errors.
    if (!pulse && pulse_r) begin
      if (prog_en_r && !prog_en) begin
        abort_seen($sformatf("pulse of %0d cycles cut by the program enable", pulse_width_r));
        pulse_finished(int'(pulse_addr_r), pulse_width_r, 1'b1);
      end else begin
        if (pulse_width_r < PULSE_MIN)
          protocol_error($sformatf("pulse of %0d cycles, below PULSE_MIN", pulse_width_r));
        pulse_finished(int'(pulse_addr_r), pulse_width_r, 1'b0);
      end
    end

    // program enable fall
    if (prog_en_r && !prog_en) begin
      if (pulse) protocol_error("program enable fell during a pulse");
      else if (pulse_r) begin
        // cut pulse, counted above
      end else if (o_busy) abort_seen("program enable fell while busy");
      else if (after_pulse_r < T_HOLD_MIN)
        protocol_error($sformatf(
                       "program enable fell %0d cycles after the last pulse", after_pulse_r));
    end

    // recovery, counted from the cycle after the last pulse cycle
    if (pulse) recovery_left_r <= recovery_cycles;
    else if (recovery_left_r > 0) recovery_left_r <= recovery_left_r - 1;

    enable_cycles_r <= prog_en ? ((enable_cycles_r < NEVER) ? enable_cycles_r + 1 : NEVER) : 0;
    after_pulse_r   <= pulse ? 0 : ((after_pulse_r < NEVER) ? after_pulse_r + 1 : NEVER);
    pulse_r         <= pulse;
    prog_en_r       <= prog_en;
    cycle_r         <= cycle_r + 1;
    if (!$isunknown({i_read, i_pulse, i_prog_en})) armed_r <= 1'b1;
  end

endmodule
