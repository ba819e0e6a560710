// =============================================================================
// zmb_flash_pins.sv: sequencer pin strobes and read access timer
// =============================================================================

module zmb_flash_pins
  import zmb_pkg::*;
#(
    parameter int T_ACC = 2
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  seq_strobe_e i_strobe,
    input  addr_t       i_addr,
    input  data_t       i_wdata,
    input  margin_e     i_margin,
    input  logic        i_mass,
    input  logic        i_preempt,
    input  logic        i_busy,
    output flash_req_t  o_flash,
    output logic        o_access_last,
    output logic        o_held
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int ACCESS_W = (T_ACC > 1) ? $clog2(T_ACC) : 1;

  localparam logic [ACCESS_W-1:0] ACCESS_LAST = ACCESS_W'(T_ACC - 1);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic [ACCESS_W-1:0] access_r;
  logic [ACCESS_W-1:0] access_nxt;
  logic                read_r;
  logic                read_nxt;
  logic                prog_r;
  logic                prog_nxt;
  logic                erase_r;
  logic                erase_nxt;
  logic                mass_r;
  logic                mass_nxt;
  logic                suspend_r;
  logic                suspend_nxt;

  logic                access_last;
  logic                read_held;

  assign access_last = (access_r == ACCESS_LAST);

  // A new read that meets the live preempt is held off in the last gate of
  // read, so a functional read never waits behind a test access that started
  // after its address phase. The sequencer sees read low and yields next cycle.
  assign read_held   = i_preempt && (i_strobe == STROBE_READ);

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------
  always_comb begin
    read_nxt    = read_r && !access_last;
    access_nxt  = access_r;
    prog_nxt    = prog_r;
    erase_nxt   = erase_r;
    mass_nxt    = mass_r;
    suspend_nxt = suspend_r;

    // Read access of T_ACC cycles
    if (read_r && !access_last) begin
      access_nxt = access_r + 1'b1;
    end

    // Suspend left from an ended erase
    if (suspend_r && !erase_r && !i_busy) begin
      suspend_nxt = 1'b0;
    end

    case (i_strobe)
      STROBE_READ: begin
        read_nxt   = 1'b1;
        access_nxt = '0;
      end
      STROBE_PROGRAM: begin
        prog_nxt = 1'b1;
      end
      STROBE_ERASE: begin
        erase_nxt   = 1'b1;
        mass_nxt    = i_mass;
        suspend_nxt = 1'b0;
      end
      STROBE_SPLIT: begin
        prog_nxt = 1'b0;
        if (erase_r) begin
          suspend_nxt = 1'b1;
        end
      end
      STROBE_RELEASE: begin
        // Lowered only without a preempt, so a read never meets its recovery
        erase_nxt = i_preempt;
        mass_nxt  = mass_r && i_preempt;
      end
      STROBE_STOP: begin
        prog_nxt  = 1'b0;
        erase_nxt = 1'b0;
        mass_nxt  = 1'b0;
      end
      default: ;
    endcase

    // Program drops, a running erase is suspended and a new erase does not
    // start. The sequencer follows in the next cycle from its registered
    // preempt.
    if (i_preempt) begin
      prog_nxt = 1'b0;
      if (!erase_r) begin
        erase_nxt = 1'b0;
        mass_nxt  = 1'b0;
      end else if (erase_nxt) begin
        suspend_nxt = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pin flops
  // ---------------------------------------------------------------------------
  // In reset the strobes drop at once. Suspend holds until busy is low, as
  // address, data and margin do in the op datapath, so the pulse being ended
  // sees no change inside its recovery time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r <= '0;
      read_r   <= 1'b0;
      prog_r   <= 1'b0;
      erase_r  <= 1'b0;
      mass_r   <= 1'b0;
      if (!i_busy) begin
        suspend_r <= 1'b0;
      end
    end else begin
      access_r  <= access_nxt;
      read_r    <= read_nxt && !read_held;
      prog_r    <= prog_nxt;
      erase_r   <= erase_nxt;
      mass_r    <= mass_nxt;
      suspend_r <= suspend_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_flash.addr       = i_addr;
  assign o_flash.wdata      = i_wdata;
  assign o_flash.read       = read_r;
  assign o_flash.margin     = i_margin;
  assign o_flash.prog       = prog_r;
  assign o_flash.erase      = erase_r;
  assign o_flash.erase_mass = mass_r;
  assign o_flash.suspend    = suspend_r;
  assign o_access_last      = access_last;
  assign o_held             = read_held;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(read_r && (prog_r || (erase_r && !suspend_r))) && !(prog_r && erase_r));

  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_busy && !read_r && !prog_r && (!erase_r || suspend_r)
                   |=> !read_r && !prog_r && (!erase_r || suspend_r));

  a_mass_with_erase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mass_r |-> erase_r);

  a_no_access_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_busy |=> (!read_r || ($past(read_r) && !$past(access_last))) &&
                   (!prog_r || $past(prog_r)) &&
                   (!erase_r || suspend_r || ($past(erase_r) && !$past(suspend_r))));

  a_read_held_for_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && read_r && !access_last |=> read_r && $stable({i_addr, i_margin}));

endmodule
