// =============================================================================
// tb_sn_model_pkg.sv: cycle reference model of the scan network
// =============================================================================

package tb_sn_model_pkg;
  import zmb_sn_pkg::*;
  import zmb_repair_pkg::*;
  import tb_sn_pkg::*;

  typedef bit bit_q[$];

  localparam int REGISTER_NODES = 2;

  // ===========================================================================
  // Instrument of the register node
  // ===========================================================================
  // This base knows the register map, the settings registers, the chain
  // access commands and the repair chain stages, and nothing of the fuses, so
  // the other read data are unknown. The repair controller model extends it.
  class sn_instrument;
    bit            held;
    bit            access_written;
    bit            access_taken;
    int            dropped_strobes;
    bit            valid_now;
    width_t        pulse_width;
    logic   [31:0] prog_timing;
    logic   [ 3:0] max_pulses;
    int            chain_bits;
    bit_q          shift_stage;
    bit_q          update_stage;

    function new();
      held            = 1'b0;
      access_written  = 1'b0;
      access_taken    = 1'b0;
      dropped_strobes = 0;
      chain_bits      = 0;
      reset(1'b1);
    endfunction

    function void set_chain_bits(int bits);
      chain_bits = bits;
      clear_stages();
    endfunction

    function void clear_stages();
      shift_stage.delete();
      update_stage.delete();
      for (int i = 0; i < chain_bits; i++) begin
        shift_stage.push_back(1'b0);
        update_stage.push_back(1'b0);
      end
    endfunction

    virtual function void reset(bit block);
      if (block) begin
        held           = 1'b0;
        access_written = 1'b0;
        access_taken   = 1'b0;
        pulse_width    = PULSE_WIDTH_RESET;
        prog_timing    = {PROG_HOLD_RESET, PROG_SETUP_RESET};
        max_pulses     = MAX_PULSES_RESET;
        clear_stages();
      end
    endfunction

    virtual function bit hit(logic [7:0] offset, bit write);
      case (offset)
        REG_COMMAND, REG_PULSE_WIDTH, REG_PROG_TIMING, REG_MAX_PULSES, REG_KEY: return 1'b1;
        REG_STATUS, REG_RESULT, REG_SESSIONS, REG_FUSE_END, REG_FAIL_ADDR, REG_FUSE_DATA:
        return !write;
        default: return 1'b0;
      endcase
    endfunction

    // Returns the mask of the data bits that are known
    virtual function word_t read(logic [7:0] offset, output word_t data);
      data = '0;
      case (offset)
        REG_KEY:         return '1;
        REG_PULSE_WIDTH: data = word_t'(pulse_width);
        REG_PROG_TIMING: data = prog_timing;
        REG_MAX_PULSES:  data = word_t'(max_pulses);
        default:         return '0;
      endcase
      return '1;
    endfunction

    virtual function void write(logic [7:0] offset, word_t data);
      if (offset == REG_PULSE_WIDTH) pulse_width = data[15:0];
      if (offset == REG_PROG_TIMING) prog_timing = data;
      if (offset == REG_MAX_PULSES) max_pulses = data[3:0];
      if (offset == REG_COMMAND) begin
        if (data[CMD_W-1:0] == CMD_CHAIN_ACCESS) access_written = 1'b1;
        if (data[CMD_W-1:0] == CMD_CHAIN_RELEASE) access_written = 1'b0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Repair chain
    // -------------------------------------------------------------------------
    virtual function bit chain_held();
      return held;
    endfunction

    // Owner and stages known
    virtual function bit chain_known();
      return 1'b1;
    endfunction

    virtual function bit chain_tail();
      return chain_held() ? shift_stage[0] : 1'b0;
    endfunction

    // Each returns 1 when the strobe reached the chain
    virtual function bit chain_shift(bit head);
      if (!chain_held()) begin
        dropped();
        return 1'b0;
      end
      void'(shift_stage.pop_front());
      shift_stage.push_back(head);
      return 1'b1;
    endfunction

    virtual function bit chain_capture();
      if (!chain_held()) begin
        dropped();
        return 1'b0;
      end
      shift_stage = update_stage;
      return 1'b1;
    endfunction

    virtual function bit chain_update();
      if (!chain_held()) begin
        dropped();
        return 1'b0;
      end
      update_stage = shift_stage;
      return 1'b1;
    endfunction

    virtual function bit_q pins();
      return update_stage;
    endfunction

    virtual function bit pins_known();
      return 1'b1;
    endfunction

    virtual function void dropped();
      dropped_strobes++;
    endfunction

    // Clock edge. With n the cycle of the CHAIN_ACCESS write, access holds
    // from cycle n + 2, and with m that of CHAIN_RELEASE it ends after m + 1.
    virtual function void tick(bit rst_n, bit repair_valid);
      held         = access_taken;
      access_taken = access_written;
    endfunction
  endclass

  // ===========================================================================
  // Chains behind a scan node
  // ===========================================================================
  class sn_chain_target;
    virtual function bit tail(int chain);
      return 1'b0;
    endfunction
    virtual function bit tail_known(int chain);
      return 1'b1;
    endfunction
    virtual function void shift(logic [31:0] scan_in);
    endfunction
    virtual function void capture();
    endfunction
    virtual function void update();
    endfunction
  endclass

  // Index 0 of a chain is its tail. Capture gives each flop its own value XOR
  // the flop nearer the head XOR its update register, inverted, so an all-zero
  // chain changes too. The core model computes the same function.
  class sn_core_chains extends sn_chain_target;
    int   n_chains;
    int   length   [];
    bit_q chains   [];
    bit_q updates  [];

    function new(int n_chains);
      this.n_chains = n_chains;
      length        = new[n_chains];
      chains        = new[n_chains];
      updates       = new[n_chains];
    endfunction

    function void set_chain(int chain, int chain_length, bit_q value);
      length[chain] = chain_length;
      chains[chain] = value;
      updates[chain].delete();
      for (int j = 0; j < chain_length; j++) updates[chain].push_back(1'b0);
    endfunction

    virtual function bit tail(int chain);
      return chains[chain][0];
    endfunction

    virtual function void shift(logic [31:0] scan_in);
      for (int c = 0; c < n_chains; c++) begin
        void'(chains[c].pop_front());
        chains[c].push_back(scan_in[c]);
      end
    endfunction

    virtual function void capture();
      for (int c = 0; c < n_chains; c++) begin
        bit_q old;
        old = chains[c];
        for (int j = 0; j < length[c]; j++) begin
          chains[c][j] = ~(old[j] ^ old[(j+1)%length[c]] ^ updates[c][j]);
        end
      end
    endfunction

    virtual function void update();
      for (int c = 0; c < n_chains; c++) updates[c] = chains[c];
    endfunction
  endclass

  // Image bit i is index i, so index 0 is the tail at bit 0 of SRAM 0. The
  // stages and their owner live in the instrument, which says when it knows
  // them. A test that clears known leaves the node's scan-out unchecked.
  class sn_repair_chain extends sn_chain_target;
    sn_instrument instrument;
    bit           known;
    int           shifts;
    int           updates;
    int           captures;

    function new(sn_instrument instrument, int chain_bits);
      this.instrument = instrument;
      this.known      = 1'b1;
      instrument.set_chain_bits(chain_bits);
    endfunction

    function bit_q update_image();
      return instrument.pins();
    endfunction

    virtual function bit tail(int chain);
      return instrument.chain_tail();
    endfunction

    virtual function bit tail_known(int chain);
      return known && instrument.chain_known();
    endfunction

    virtual function void shift(logic [31:0] scan_in);
      if (instrument.chain_shift(scan_in[0])) shifts++;
    endfunction

    virtual function void capture();
      if (instrument.chain_capture()) captures++;
    endfunction

    virtual function void update();
      if (instrument.chain_update()) updates++;
    endfunction
  endclass

  // ===========================================================================
  // One node
  // ===========================================================================
  class sn_node;
    int                    position;
    node_addr_t            address;
    bit                    is_scan;
    int                    max_chains;
    int                    bus_width;
    int                    hw;
    logic           [31:0] lane_mask;
    sn_chain_target        target;
    sn_instrument          instrument;

    // Registers
    logic           [ 3:0] status;
    int                    frame_words;
    bit                    enable;
    int                    slot_word;
    int                    slot_lane;
    int                    slot_chains;
    int                    capture_at;
    bit                    error;

    // Framing
    bit                    in_packet;
    int                    sub;
    word_t                 collect;
    logic           [ 3:0] ptype;
    node_addr_t            paddr;
    int                    pcount;
    longint                remaining;
    longint                position_in;
    int                    pframe;
    bit                    takes_part;
    reg_addr_t             current;
    bit                    increment;
    word_t                 read_value;
    word_t                 read_known;

    // Chain controls
    bit                    window;
    bit                    capture_strobe;
    bit                    update_strobe;

    // Output register
    bit                    out_valid;
    logic           [31:0] out_data;
    logic           [31:0] out_known;
    bit                    out_error;

    // This cycle
    bit                    shift_now;
    logic           [31:0] scan_in_now;
    logic           [ 3:0] events;
    logic           [ 3:0] cleared;

    function new(int position, bit is_scan, int max_chains, int bus_width, sn_chain_target target,
                 sn_instrument instrument);
      this.position   = position;
      this.address    = node_addr_t'(position);
      this.is_scan    = is_scan;
      this.max_chains = is_scan ? max_chains : 0;
      this.bus_width  = bus_width;
      this.hw         = 32 / bus_width;
      this.lane_mask  = (bus_width == 32) ? 32'hFFFF_FFFF : (32'd1 << bus_width) - 1;
      this.target     = target;
      this.instrument = instrument;
      clear();
    endfunction

    function void clear();
      status         = '0;
      frame_words    = 1;
      enable         = 1'b0;
      slot_word      = 0;
      slot_lane      = 0;
      slot_chains    = 1;
      capture_at     = 0;
      error          = 1'b0;
      in_packet      = 1'b0;
      sub            = 0;
      collect        = '0;
      window         = 1'b0;
      capture_strobe = 1'b0;
      update_strobe  = 1'b0;
      out_valid      = 1'b0;
      out_data       = '0;
      out_known      = '0;
      out_error      = 1'b0;
    endfunction

    function bit scan_enable();
      return is_scan && enable && !window && !error;
    endfunction

    function logic [31:0] chain_mask();
      return (slot_chains >= 32) ? 32'hFFFF_FFFF : (32'd1 << slot_chains) - 1;
    endfunction

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------
    function word_t id_value();
      word_t value;
      value        = '0;
      value[7:0]   = is_scan ? KIND_SCAN : KIND_REGISTER;
      value[13:8]  = address;
      value[23:16] = 8'(max_chains);
      value[31:24] = 8'(bus_width);
      return value;
    endfunction

    function void read_register(reg_addr_t addr, output word_t value, output word_t known);
      value = '0;
      known = '1;
      if (!is_scan && addr >= INSTRUMENT_BASE && addr <= INSTRUMENT_LAST) begin
        logic [7:0] offset;
        offset = 8'(addr - INSTRUMENT_BASE);
        if (instrument.hit(offset, 1'b0)) known = instrument.read(offset, value);
        return;
      end
      case (addr)
        NODE_ID: value = id_value();
        NODE_STATUS: value = word_t'(status);
        NODE_FRAME_WORDS: value = word_t'(frame_words);
        NODE_ENABLE: if (is_scan) value = word_t'(enable);
        NODE_SLOT: if (is_scan) value = {8'd0, 8'(slot_chains), 8'(slot_lane), 8'(slot_word)};
        NODE_CAPTURE_AT: if (is_scan) value = word_t'(capture_at);
        default: value = '0;
      endcase
    endfunction

    function void refuse();
      events[STATUS_WRITE_REFUSED] = 1'b1;
    endfunction

    function void write_register(reg_addr_t addr, word_t value);
      if (!is_scan && addr >= INSTRUMENT_BASE && addr <= INSTRUMENT_LAST) begin
        logic [7:0] offset;
        offset = 8'(addr - INSTRUMENT_BASE);
        if (instrument.hit(offset, 1'b1)) instrument.write(offset, value);
        else refuse();
        return;
      end
      case (addr)
        NODE_STATUS: cleared = value[STATUS_W-1:0];
        NODE_FRAME_WORDS: begin
          if (value[7:0] == 8'd0) refuse();
          else frame_words = int'(value[7:0]);
        end
        NODE_ENABLE: begin
          if (is_scan) enable = value[0];
          else refuse();
        end
        NODE_SLOT: begin
          int word, lane, chains;
          word   = int'(value[7:0]);
          lane   = int'(value[15:8]);
          chains = int'(value[23:16]);
          if (!is_scan || chains == 0 || chains > max_chains || lane + chains > bus_width) begin
            refuse();
          end else begin
            slot_word   = word;
            slot_lane   = lane;
            slot_chains = chains;
          end
        end
        NODE_CAPTURE_AT: begin
          if (is_scan) capture_at = int'(value[15:0]);
          else refuse();
        end
        default: refuse();
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Header
    // -------------------------------------------------------------------------
    function void decode(word_t header);
      bit     addressed;
      longint length;
      ptype  = header[3:0];
      paddr  = header[9:4];
      pcount = int'(header[25:10]);
      if (header[31:26] != tb_header_check(header[25:0]) || ptype < 4'd1 || ptype > 4'd5) begin
        error = 1'b1;
        return;
      end
      addressed  = (paddr == address) || (paddr == BROADCAST);
      takes_part = 1'b0;
      length     = 0;
      case (ptype)
        PKT_WRITE: length = longint'(pcount + 1) * hw;
        PKT_READ: begin
          length = longint'(pcount + 1) * hw;
          if (paddr == BROADCAST) events[STATUS_READ_REFUSED] = 1'b1;
        end
        PKT_SCAN: begin
          length = longint'(pcount) * frame_words;
          pframe = frame_words;
          if (is_scan && enable) begin
            if (slot_word < frame_words) takes_part = 1'b1;
            else if (pcount >= 1) events[STATUS_SLOT_OUTSIDE] = 1'b1;
          end
        end
        PKT_CAPTURE: begin
          length     = pcount;
          takes_part = is_scan && enable && addressed;
          if (takes_part && pcount < capture_at + 2) events[STATUS_CAPTURE_SHORT] = 1'b1;
        end
        default: begin
          length     = pcount;
          takes_part = is_scan && enable && addressed;
        end
      endcase
      if (length > 0) begin
        in_packet   = 1'b1;
        remaining   = length;
        position_in = 0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Payload word
    // -------------------------------------------------------------------------
    function void payload(logic [31:0] data, inout logic [31:0] data_out,
                          inout logic [31:0] known_out, inout bit capture_next,
                          inout bit update_next, inout bit window_next);
      longint word_index;
      int     part;
      word_index = position_in / hw;
      part       = int'(position_in % hw);
      case (ptype)
        PKT_WRITE, PKT_READ: begin
          if (part == 0) collect = '0;
          collect |= word_t'(data & lane_mask) << (part * bus_width);
          if (word_index == 0) begin
            if (part == hw - 1) begin
              current   = collect[15:0];
              increment = collect[16];
            end
          end else if (ptype == PKT_WRITE) begin
            if (part == hw - 1) begin
              if (paddr == address || paddr == BROADCAST) write_register(current, collect);
              if (increment) current++;
            end
          end else begin
            if (paddr == address) begin
              if (part == 0) read_register(current, read_value, read_known);
              data_out  = (read_value >> (part * bus_width)) & lane_mask;
              known_out = (read_known >> (part * bus_width)) & lane_mask;
            end
            if (part == hw - 1 && increment) current++;
          end
        end
        PKT_SCAN: begin
          if (takes_part && int'(position_in % pframe) == slot_word) begin
            logic [31:0] chain_in;
            chain_in = '0;
            for (int c = 0; c < slot_chains; c++) begin
              chain_in[c]            = data[slot_lane+c];
              data_out[slot_lane+c]  = target.tail(c);
              known_out[slot_lane+c] = target.tail_known(c);
            end
            shift_now   = 1'b1;
            scan_in_now = chain_in;
            target.shift(chain_in);
          end
        end
        PKT_CAPTURE: begin
          if (takes_part && pcount >= 2) begin
            if (position_in == 0) window_next = 1'b1;
            if (position_in == pcount - 1) window_next = 1'b0;
            if (pcount >= capture_at + 2 && position_in == capture_at) capture_next = 1'b1;
          end
        end
        default: begin
          if (takes_part && position_in == 0) update_next = 1'b1;
        end
      endcase
      position_in++;
      remaining--;
      if (remaining == 0) in_packet = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // One clock cycle
    // -------------------------------------------------------------------------
    // Strobes of this cycle act on the chains at the edge that ends it.
    function void step(bit in_reset, bit in_valid, logic [31:0] in_data, logic [31:0] in_known,
                       bit in_error);
      logic [31:0] data_out;
      logic [31:0] known_out;
      bit          capture_next;
      bit          update_next;
      bit          window_next;

      shift_now   = 1'b0;
      scan_in_now = '0;
      events      = '0;
      cleared     = '0;
      if (in_reset) begin
        clear();
        return;
      end

      if (capture_strobe) target.capture();
      if (update_strobe) target.update();

      data_out     = in_data & lane_mask;
      known_out    = in_known & lane_mask;
      capture_next = 1'b0;
      update_next  = 1'b0;
      window_next  = window;
      if (in_valid && !error) begin
        if (!in_packet) begin
          if (sub == 0) collect = '0;
          collect |= word_t'(in_data & lane_mask) << (sub * bus_width);
          if (sub == hw - 1) begin
            sub = 0;
            decode(collect);
          end else begin
            sub++;
          end
        end else begin
          payload(in_data, data_out, known_out, capture_next, update_next, window_next);
        end
      end

      status         = (status & ~cleared) | events;
      window         = window_next;
      capture_strobe = capture_next;
      update_strobe  = update_next;
      out_valid      = in_valid;
      out_data       = data_out;
      out_known      = known_out;
      out_error      = in_error | error;
    endfunction
  endclass

  // ===========================================================================
  // Whole network
  // ===========================================================================
  class sn_net_model;
    int                    bus_width;
    int                    hw;
    int                    n_cores;
    int                    max_chains;
    logic           [31:0] lane_mask;
    sn_instrument          instrument;
    sn_repair_chain        repair;
    sn_core_chains         cores      [];
    sn_node                nodes      [];

    // Predictions of the current cycle
    bit                    out_valid;
    logic           [31:0] out_data;
    logic           [31:0] out_known;
    bit                    out_error;
    bit                    scan_enable[];
    bit                    shift      [];
    bit                    capture    [];
    bit                    update     [];
    logic           [31:0] scan_in    [];

    // Counts
    longint                cycles;
    longint                shifts     [];

    function new(int bus_width, int n_cores, int max_chains, int chain_bits,
                 sn_instrument instrument = null);
      this.bus_width  = bus_width;
      this.hw         = 32 / bus_width;
      this.n_cores    = n_cores;
      this.max_chains = max_chains;
      this.lane_mask  = (bus_width == 32) ? 32'hFFFF_FFFF : (32'd1 << bus_width) - 1;
      if (instrument == null) this.instrument = new();
      else this.instrument = instrument;
      repair      = new(this.instrument, chain_bits);
      cores       = new[n_cores];
      nodes       = new[n_cores + REGISTER_NODES];
      scan_enable = new[n_cores];
      shift       = new[n_cores];
      capture     = new[n_cores];
      update      = new[n_cores];
      scan_in     = new[n_cores];
      shifts      = new[n_cores];
      nodes[0]    = new(0, 1'b0, 0, bus_width, null, this.instrument);
      nodes[1]    = new(1, 1'b1, 1, bus_width, repair, this.instrument);
      for (int i = 0; i < n_cores; i++) begin
        cores[i] = new(max_chains);
        nodes[i+REGISTER_NODES] =
            new(i + REGISTER_NODES, 1'b1, max_chains, bus_width, cores[i], this.instrument);
      end
    endfunction

    function sn_node core_node(int core);
      return nodes[core+REGISTER_NODES];
    endfunction

    // Takes the tester pins of one cycle, sets the predictions of that cycle
    // and moves to the next
    function void cycle(bit rst_n, bit sn_rst_n, bit valid, logic [31:0] data, bit repair_valid = 1'b1);
      bit node_reset;
      node_reset           = !(rst_n && sn_rst_n);
      instrument.valid_now = repair_valid;

      out_valid  = nodes[nodes.size()-1].out_valid;
      out_data   = nodes[nodes.size()-1].out_data;
      out_known  = nodes[nodes.size()-1].out_known;
      out_error  = nodes[nodes.size()-1].out_error;
      for (int i = 0; i < n_cores; i++) begin
        scan_enable[i] = !node_reset && core_node(i).scan_enable();
        capture[i]     = !node_reset && core_node(i).capture_strobe;
        update[i]      = !node_reset && core_node(i).update_strobe;
      end

      // Last node first, so every node reads the register of the one before
      for (int k = nodes.size() - 1; k >= 0; k--) begin
        if (k == 0) begin
          nodes[k].step(node_reset, valid, data & lane_mask, lane_mask, 1'b0);
        end else begin
          nodes[k].step(node_reset, nodes[k-1].out_valid, nodes[k-1].out_data, nodes[k-1].out_known,
                        nodes[k-1].out_error);
        end
      end

      for (int i = 0; i < n_cores; i++) begin
        shift[i]   = core_node(i).shift_now;
        scan_in[i] = core_node(i).scan_in_now;
        if (shift[i]) shifts[i]++;
      end

      if (!rst_n) instrument.reset(1'b1);
      else if (!sn_rst_n) instrument.reset(1'b0);
      instrument.tick(rst_n, repair_valid);
      cycles++;
    endfunction
  endclass

endpackage
