// =============================================================================
// zmb_func_arbiter.sv: AHB-Lite read port and macro pin mux
// =============================================================================

module zmb_func_arbiter
  import zmb_pkg::*;
#(
    parameter int N_MACROS       = 4,
    parameter int SECTOR_BITS    = 6,
    parameter int ROW_BITS       = 7,
    parameter int COL_BITS       = 4,
    parameter int T_ACC          = 2,
    parameter int WATCHDOG_LIMIT = 1024
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_hsel,
    /* verilator lint_off UNUSEDSIGNAL */
    // Byte lanes, high address bits, SEQ versus NONSEQ, size, burst,
    // protection and write data play no part: whole words are read
    input  logic       [        31:0]       i_haddr,
    input  logic       [         1:0]       i_htrans,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            i_hwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [         2:0]       i_hsize,
    input  logic       [         2:0]       i_hburst,
    input  logic       [         3:0]       i_hprot,
    input  logic       [        63:0]       i_hwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            i_hready,
    output logic                            o_hreadyout,
    output logic                            o_hresp,
    output logic       [        63:0]       o_hrdata,
    output logic       [         7:0]       o_hrdata_check,
    input  flash_req_t [N_MACROS-1:0]       i_test_flash,
    input  logic       [N_MACROS-1:0]       i_yield,
    output logic       [N_MACROS-1:0]       o_preempt,
    input  logic       [N_MACROS-1:0]       i_locked,
    input  logic       [N_MACROS-1:0][63:0] i_spare_map,
    output flash_req_t [N_MACROS-1:0]       o_flash,
    input  flash_rsp_t [N_MACROS-1:0]       i_flash
);

  // ---------------------------------------------------------------------------
  // Geometry and bus fields
  // ---------------------------------------------------------------------------
  localparam int OFFSET_BITS = ROW_BITS + COL_BITS;
  localparam int WORD_BITS = SECTOR_BITS + OFFSET_BITS;
  localparam addr_t WORD_MASK = addr_t'((1 << WORD_BITS) - 1);

  localparam int HADDR_WORD_LSB = 3;
  localparam int HADDR_MACRO_LSB = 20;
  localparam int HDATA_W = 64;

  localparam int ACCESS_W = (T_ACC > 1) ? $clog2(T_ACC) : 1;
  localparam int WAIT_W = $clog2(WATCHDOG_LIMIT + 1);
  localparam logic [ACCESS_W-1:0] ACCESS_LAST = ACCESS_W'(T_ACC - 1);
  localparam logic [WAIT_W-1:0] WAIT_LAST = WAIT_W'(WATCHDOG_LIMIT - 1);

  // ---------------------------------------------------------------------------
  // Address phase decode
  // ---------------------------------------------------------------------------
  // Kept shallow on purpose: read_hit drives o_preempt and the read flops in
  // the same cycle as the address phase.
  logic                         request_valid;
  addr_t                        request_word;
  macro_t                       request_macro;
  logic   [MAX_SECTOR_BITS-1:0] request_sector;
  logic                         word_in_range;
  logic   [       N_MACROS-1:0] spare_hit;
  logic   [       N_MACROS-1:0] read_hit;
  logic                         read_accept;
  logic                         error_accept;

  assign request_valid  = i_hsel & i_htrans[1] & i_hready;
  assign request_word   = i_haddr[HADDR_WORD_LSB+:ADDR_W];
  assign request_macro  = i_haddr[HADDR_MACRO_LSB+:MACRO_W];
  assign request_sector = MAX_SECTOR_BITS'(request_word[OFFSET_BITS+:SECTOR_BITS]);
  assign word_in_range  = (request_word & ~WORD_MASK) == '0;

  // The sector is decoded one-hot from two predecoded halves and ANDed with
  // the locked spare maps, because a multiplexer tree would hang every map
  // bit on the select lines of a few late address bits.
  localparam int HALF_BITS = MAX_SECTOR_BITS / 2;
  localparam int HALF_COUNT = 1 << HALF_BITS;
  localparam int SECTOR_COUNT = 1 << MAX_SECTOR_BITS;

  logic [  HALF_COUNT-1:0] sector_low_hot;
  logic [  HALF_COUNT-1:0] sector_high_hot;
  logic [SECTOR_COUNT-1:0] sector_hot;

  for (genvar h = 0; h < HALF_COUNT; h++) begin : gen_sector_half
    assign sector_low_hot[h]  = request_sector[HALF_BITS-1:0] == HALF_BITS'(h);
    assign sector_high_hot[h] = request_sector[MAX_SECTOR_BITS-1:HALF_BITS] == HALF_BITS'(h);
  end

  for (genvar k = 0; k < SECTOR_COUNT; k++) begin : gen_sector_hot
    assign sector_hot[k] = sector_high_hot[k/HALF_COUNT] & sector_low_hot[k%HALF_COUNT];
  end

  logic [N_MACROS-1:0][SECTOR_COUNT-1:0] locked_map;

  for (genvar m = 0; m < N_MACROS; m++) begin : gen_decode
    assign locked_map[m] = i_locked[m] ? i_spare_map[m] : '0;
    assign spare_hit[m] = |(sector_hot & locked_map[m]);
    assign read_hit[m] = request_valid & i_rst_n & ~i_hwrite & word_in_range
                       & (request_macro == MACRO_W'(m)) & ~spare_hit[m];
  end

  assign read_accept  = |read_hit;
  assign error_accept = request_valid & ~read_accept;

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  logic                  pending_r;
  logic                  active_r;
  macro_t                macro_r;
  addr_t                 word_r;
  logic   [ACCESS_W-1:0] access_count_r;
  logic   [  WAIT_W-1:0] wait_count_r;
  logic   [N_MACROS-1:0] preempt_r;
  logic   [N_MACROS-1:0] claim;
  logic   [N_MACROS-1:0] macro_free;
  logic   [N_MACROS-1:0] start_hit;
  logic   [N_MACROS-1:0] start_pending;
  logic   [N_MACROS-1:0] start;
  logic                  read_start;
  logic                  capture;
  logic                  expire;
  addr_t                 start_word;

  for (genvar m = 0; m < N_MACROS; m++) begin : gen_start
    assign macro_free[m] = i_yield[m] & ~i_flash[m].busy;
    assign start_hit[m] = read_hit[m] & macro_free[m];
    assign start_pending[m] = i_rst_n & pending_r & (macro_r == MACRO_W'(m)) & macro_free[m];
    assign start[m] = start_hit[m] | start_pending[m];
  end

  assign read_start = |start;
  assign capture    = active_r & (access_count_r == ACCESS_LAST);
  assign expire     = pending_r & ~|start_pending & (wait_count_r == WAIT_LAST);
  assign start_word = pending_r ? word_r : request_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r      <= 1'b0;
      active_r       <= 1'b0;
      macro_r        <= '0;
      word_r         <= '0;
      access_count_r <= '0;
      wait_count_r   <= '0;
      preempt_r      <= '0;
    end else begin
      pending_r <= (read_accept & ~|start_hit) | (pending_r & ~|start_pending & ~expire);
      active_r  <= read_start | (active_r & ~capture);
      preempt_r <= read_hit | (preempt_r & ~{N_MACROS{capture | expire}});

      // These load on any transfer, because they are read only while a read
      // is pending or in flight, and no transfer is taken then. The late
      // address phase hit stays out of their enables.
      if (request_valid) begin
        macro_r <= request_macro;
        word_r  <= request_word;
      end

      if (!active_r) begin
        access_count_r <= '0;
      end else begin
        access_count_r <= access_count_r + 1'b1;
      end

      // Counts the cycles a pending read could not start, address phase included
      if (request_valid) begin
        wait_count_r <= WAIT_W'(1);
      end else if (pending_r && !(|start_pending)) begin
        wait_count_r <= wait_count_r + 1'b1;
      end
    end
  end

  assign claim = ({N_MACROS{i_rst_n}} & preempt_r) | read_hit;

  // ---------------------------------------------------------------------------
  // Pin ownership
  // ---------------------------------------------------------------------------
  // The port takes address, read, margin and write data when its read starts
  // and returns them after the first cycle without a preempt. Erase, mass
  // erase and suspend are copied from the edge after the preempt finds the
  // erase suspended, ahead of the read, because a link reset of the wrapper
  // can drop the test channel's erase while the read waits for busy low, and
  // a second recovery would then be added to the read. If it was dropped, the
  // port lowers the erase at the first edge without a read on the pins, once
  // it owns the macro or its claim has ended, and keeps the pins it holds,
  // suspend high, until busy is low. Busy rises in the cycle the erase falls,
  // so the test channel cannot start under the held pins, and a read that
  // follows waits for busy low.
  logic  [N_MACROS-1:0] read_r;
  logic  [N_MACROS-1:0] own_r;
  logic  [N_MACROS-1:0] park_r;
  logic  [N_MACROS-1:0] erase_hold_r;
  logic  [N_MACROS-1:0] mass_hold_r;
  logic  [N_MACROS-1:0] suspend_hold_r;
  logic  [N_MACROS-1:0] own_nxt;
  logic  [N_MACROS-1:0] park_nxt;
  logic  [N_MACROS-1:0] erase_hold_nxt;
  logic  [N_MACROS-1:0] mass_hold_nxt;
  logic  [N_MACROS-1:0] suspend_hold_nxt;
  logic  [N_MACROS-1:0] read_nxt;
  logic  [N_MACROS-1:0] lowering;
  addr_t [N_MACROS-1:0] addr_r;

  // Ownership next state. The address phase hit arrives late, so the state is
  // worked out for a hit and for no hit from early signals, and the hit only
  // selects between the two.
  typedef struct packed {
    logic own;
    logic park;
    logic erase_hold;
    logic mass_hold;
    logic suspend_hold;
  } pin_state_t;

  function automatic pin_state_t pins_next(pin_state_t state, logic rst_n, logic busy,
                                           logic start_now, logic claim_now, logic read_next,
                                           logic test_erase, logic test_mass, logic test_suspend);
    pin_state_t next;
    next = state;
    if (!rst_n) begin
      next.erase_hold = 1'b0;
      next.mass_hold  = 1'b0;
      if (!busy && !(state.park && state.erase_hold)) begin
        next.own          = 1'b0;
        next.park         = 1'b0;
        next.suspend_hold = 1'b0;
      end
    end else if (start_now && !state.own) begin
      next.own = 1'b1;
      if (!(state.park && state.erase_hold)) begin
        next.park         = test_erase;
        next.erase_hold   = test_erase;
        next.mass_hold    = test_mass;
        next.suspend_hold = test_suspend;
      end
    end else if (state.park && !state.erase_hold) begin
      if (!busy) begin
        next.own  = start_now;
        next.park = 1'b0;
      end
    end else if (!state.own && !state.park && claim_now && test_erase && test_suspend) begin
      next.park         = 1'b1;
      next.erase_hold   = 1'b1;
      next.mass_hold    = test_mass;
      next.suspend_hold = 1'b1;
    end else if (state.park && !test_erase && !read_next && (state.own || !claim_now)) begin
      next.erase_hold = 1'b0;
      next.mass_hold  = 1'b0;
    end else if ((state.own || state.park) && !claim_now) begin
      next.own  = 1'b0;
      next.park = 1'b0;
    end
    return next;
  endfunction

  for (genvar m = 0; m < N_MACROS; m++) begin : gen_pins
    pin_state_t pins_r;
    pin_state_t pins_on_hit;
    pin_state_t pins_on_miss;
    logic       start_on_hit;
    logic       read_held;

    assign read_nxt[m] = start[m] | (read_r[m] & ~capture);
    assign lowering[m] = park_r[m] & ~erase_hold_r[m];

    assign pins_r = '{own_r[m], park_r[m], erase_hold_r[m], mass_hold_r[m], suspend_hold_r[m]};
    assign start_on_hit = macro_free[m] | start_pending[m];
    assign read_held = read_r[m] & ~capture;

    assign pins_on_hit = pins_next(
        pins_r,
        i_rst_n,
        i_flash[m].busy,
        start_on_hit,
        1'b1,
        start_on_hit | read_held,
        i_test_flash[m].erase,
        i_test_flash[m].erase_mass,
        i_test_flash[m].suspend
    );
    assign pins_on_miss = pins_next(
        pins_r,
        i_rst_n,
        i_flash[m].busy,
        start_pending[m],
        i_rst_n & preempt_r[m],
        start_pending[m] | read_held,
        i_test_flash[m].erase,
        i_test_flash[m].erase_mass,
        i_test_flash[m].suspend
    );

    assign {own_nxt[m], park_nxt[m], erase_hold_nxt[m], mass_hold_nxt[m], suspend_hold_nxt[m]} =
        read_hit[m] ? pins_on_hit : pins_on_miss;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_r[m] <= 1'b0;
      end else begin
        read_r[m] <= read_nxt[m];
      end
      own_r[m]          <= own_nxt[m];
      park_r[m]         <= park_nxt[m];
      erase_hold_r[m]   <= erase_hold_nxt[m];
      mass_hold_r[m]    <= mass_hold_nxt[m];
      suspend_hold_r[m] <= suspend_hold_nxt[m];
    end

    always_ff @(posedge i_clk) begin
      if (start[m]) begin
        addr_r[m] <= start_word;
      end
    end

    always_comb begin
      o_flash[m] = i_test_flash[m];
      if (own_r[m]) begin
        o_flash[m].addr   = addr_r[m];
        o_flash[m].wdata  = '0;
        o_flash[m].read   = read_r[m];
        o_flash[m].margin = MARGIN_NORMAL;
      end
      if (park_r[m]) begin
        o_flash[m].erase      = erase_hold_r[m];
        o_flash[m].erase_mass = mass_hold_r[m];
        o_flash[m].suspend    = suspend_hold_r[m];
      end
    end
  end

  assign o_preempt = claim;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  data_t selected_rdata;
  data_t data_r;

  always_comb begin
    selected_rdata = '0;
    for (int m = 0; m < N_MACROS; m++) begin
      if (macro_r == MACRO_W'(m)) begin
        selected_rdata = i_flash[m].rdata;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      data_r <= selected_rdata;
    end
  end

  assign o_hrdata       = data_r[HDATA_W-1:0];
  assign o_hrdata_check = data_r[DATA_W-1:HDATA_W];

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  // These flops have no reset and are loaded every cycle. A data phase that
  // meets reset turns into the first ERROR cycle at once, so the response
  // overrides below are combinational from i_rst_n.
  logic data_wait_r;
  logic data_okay_r;
  logic error_first_r;
  logic error_second_r;
  logic error_first;
  logic data_phase;

  always_ff @(posedge i_clk) begin
    data_wait_r    <= i_rst_n & (read_accept | (data_wait_r & ~capture & ~expire));
    data_okay_r    <= i_rst_n & data_wait_r & capture;
    error_first_r  <= error_accept | (i_rst_n & data_wait_r & expire);
    error_second_r <= error_first;
  end

  // The reset enters each response output in its last gate
  assign data_phase  = data_wait_r | data_okay_r;
  assign error_first = error_first_r | (~i_rst_n & data_phase);
  assign o_hreadyout = ~((data_wait_r | error_first_r) | (~i_rst_n & data_phase));
  assign o_hresp     = (error_first_r | error_second_r) | (~i_rst_n & data_phase);

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  if (WATCHDOG_LIMIT < 2 || T_ACC < 1 || WORD_BITS > ADDR_W || SECTOR_BITS > MAX_SECTOR_BITS ||
      N_MACROS < 1 || N_MACROS > MAX_MACROS) begin : gen_parameter_check
    $error("zmb_func_arbiter: unsupported parameters");
  end

  assert property (@(posedge i_clk) !i_rst_n |-> o_preempt == '0)
  else $error("zmb_func_arbiter: preempt during reset");

  assert property (@(posedge i_clk) o_hresp && !o_hreadyout |=> o_hresp && o_hreadyout)
  else $error("zmb_func_arbiter: ERROR response shorter than two cycles");

  assert property (@(posedge i_clk) !i_rst_n && !o_hresp |-> o_hreadyout)
  else $error("zmb_func_arbiter: wait state during reset");

  // Reset is synchronous, so each check below also tests the sampled i_rst_n:
  // disable iff alone sees the released reset at the edge that ends it.
  logic                single_claim;
  logic [N_MACROS-1:0] start_allowed;

  assign single_claim = $onehot0(read_r) && $onehot0(preempt_r);

  for (genvar m = 0; m < N_MACROS; m++) begin : gen_start_allowed
    assign start_allowed[m] = o_preempt[m] & i_yield[m] & ~i_flash[m].busy;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && data_wait_r |-> !request_valid)
  else $error("zmb_func_arbiter: transfer accepted during a wait state");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> single_claim)
  else $error("zmb_func_arbiter: more than one macro claimed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !(pending_r && active_r))
  else $error("zmb_func_arbiter: read pending and in flight together");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (pending_r || active_r) |-> data_wait_r)
  else $error("zmb_func_arbiter: read without a data phase");

  for (genvar m = 0; m < N_MACROS; m++) begin : gen_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && read_r[m] |-> i_yield[m] && o_preempt[m])
    else $error("zmb_func_arbiter: read on macro %0d without yield", m);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !read_r[m] && !start_allowed[m] |=> !read_r[m])
    else $error("zmb_func_arbiter: read on macro %0d started too early", m);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_preempt[m] && i_yield[m] |=> i_yield[m])
    else $error("zmb_func_arbiter: macro %0d taken back under preempt", m);

    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && read_r[m] |-> own_r[m])
    else $error("zmb_func_arbiter: read on macro %0d without its pins", m);

    // An erase is held ahead of the read only under the claim, and for one
    // cycle after it ends
    // verilog_format: off
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && park_r[m] && !own_r[m] && !lowering[m]
        |-> o_preempt[m] || $past(o_preempt[m]))
    else $error("zmb_func_arbiter: erase held on macro %0d without a claim", m);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && park_r[m] && erase_hold_r[m] && !own_r[m] && o_preempt[m]
        |=> erase_hold_r[m])
    else $error("zmb_func_arbiter: erase held on macro %0d lowered before its read", m);
    // verilog_format: on

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && own_r[m] && !lowering[m] |-> i_yield[m])
    else $error("zmb_func_arbiter: macro %0d owned without yield", m);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && park_r[m] && erase_hold_r[m] |-> suspend_hold_r[m])
    else $error("zmb_func_arbiter: erase held on macro %0d is not suspended", m);

    // verilog_format: off
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && read_r[m] |-> !$fell(o_flash[m].erase))
    else $error("zmb_func_arbiter: erase fell under a read on macro %0d", m);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && read_r[m] ##1 read_r[m] |-> $stable(addr_r[m]))
    else $error("zmb_func_arbiter: address moved during a read on macro %0d", m);
    // verilog_format: on
  end

  for (genvar m = 0; m < N_MACROS; m++) begin : gen_formal_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (!read_r[m] || capture) && !start_allowed[m] |=> !read_r[m])
    else $error("zmb_func_arbiter: read on macro %0d restarted without a grant", m);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_flash[m].busy |=> $stable({o_flash[m].addr, o_flash[m].margin}))
    else $error("zmb_func_arbiter: macro %0d address or margin moved after busy", m);
  end

  // Busy watchdog: a read that has not started WATCHDOG_LIMIT cycles after its
  // address phase gets ERROR there, never earlier, and a started read ends
  // with OKAY T_ACC + 1 cycles after its start.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && read_accept && !read_start ##1 (i_rst_n && !read_start)[*WATCHDOG_LIMIT-1]
      |=> o_hresp && !o_hreadyout)
  else $error("zmb_func_arbiter: waiting read not ended at the watchdog limit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && read_accept && !read_start ##1 (i_rst_n && !read_start)[*1:WATCHDOG_LIMIT-1]
      |-> !o_hresp && !o_hreadyout)
  else $error("zmb_func_arbiter: waiting read ended before the watchdog limit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && read_start |=> (!o_hreadyout && !o_hresp)[*T_ACC] ##1 (o_hreadyout && !o_hresp))
  else $error("zmb_func_arbiter: started read not ended with OKAY after T_ACC + 1 cycles");

endmodule
