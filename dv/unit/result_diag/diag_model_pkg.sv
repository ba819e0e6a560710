// =============================================================================
// diag_model_pkg.sv: reference model of the diagnosis unit
// =============================================================================

package diag_model_pkg;
  import zmb_pkg::*;

  // ---------------------------------------------------------------------------
  // One cycle of stimulus
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                      valid;
    result_t                 result;
    macro_t                  macro;
    logic [ELEMENT_ID_W-1:0] elem_id;
    bit                      halt_mode;
    bit                      start;
    bit                      cont;
    bit                      pop;
    bit                      clear;
    bit                      hist_clear;
    bit                      read;
    reg_addr_t               read_addr;
  } diag_stim_t;

  // ---------------------------------------------------------------------------
  // Outputs seen after a clock edge
  // ---------------------------------------------------------------------------
  typedef struct {
    logic                   busy;
    logic [LOG_COUNT_W-1:0] log_count;
    logic                   saturated;
    logic                   error;
    logic                   halted;
    logic                   done;
    end_code_e              done_code;
    logic                   fail;
    fail_record_t           fail_record;
    reg_data_t              read_data;
  } diag_outputs_t;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // The model is stepped once per clock edge with the inputs of the cycle
  // before it. A record taken in cycle c has its effects visible in cycle c+2
  // and meets the pops, clears and continues driven in cycle c+1.
  class diag_model;
    localparam int unsigned OVERFLOW_MAX = (1 << OVERFLOW_W) - 1;
    localparam int unsigned COUNTER_MAX = (1 << HIST_COUNTER_W) - 1;

    int                                 macro_offset;

    fail_record_t                       log                       [        $];
    int unsigned                        overflow;
    bit                                 saturated;
    fail_record_t                       err;
    bit                                 err_valid;
    data_t                              snapshot_rdata;
    logic            [ELEMENT_ID_W-1:0] snapshot_elem_id;
    int unsigned                        hist                      [HIST_BINS];
    bit                                 error;
    bit                                 halted;
    bit                                 done;
    end_code_e                          done_code;
    bit                                 fail;
    bit                                 busy;
    reg_data_t                          read_data;

    bit                                 pending_valid;
    result_t                            pending_result;
    fail_record_t                       pending_record;
    bit                                 pending_fail;

    // Statistics
    longint unsigned                    fails_total;
    longint unsigned                    fails_logged;
    longint unsigned                    fails_counted;
    longint unsigned                    fails_dropped;
    longint unsigned                    meet_push_pop_full;
    longint unsigned                    meet_push_pop_empty;
    longint unsigned                    meet_clear_push;
    longint unsigned                    meet_clear_count;
    longint unsigned                    meet_hist_clear_increment;
    longint unsigned                    meet_err_read_update;
    longint unsigned                    halts;
    longint unsigned                    ends;

    function new(int offset);
      macro_offset = offset;
      reset();
    endfunction

    function void reset();
      log.delete();
      overflow         = 0;
      saturated        = 0;
      err              = '0;
      err_valid        = 0;
      snapshot_rdata   = '0;
      snapshot_elem_id = '0;
      foreach (hist[b]) hist[b] = 0;
      error          = 0;
      halted         = 0;
      done           = 0;
      done_code      = END_OK;
      fail           = 0;
      busy           = 0;
      read_data      = '0;
      pending_valid  = 0;
      pending_result = '0;
      pending_record = '0;
      pending_fail   = 0;
    endfunction

    // Fail verdict and type of a record
    static function bit is_fail(result_t r, output fail_type_e fail_type);
      fail_type = FAIL_READ;
      case (r.kind)
        RES_READ: begin
          fail_type = FAIL_READ;
          return r.rdata !== r.expected;
        end
        RES_PROGRAM: begin
          fail_type = FAIL_PROGRAM;
          return r.fail;
        end
        RES_ERASE: begin
          fail_type = FAIL_ERASE;
          return 1;
        end
        RES_OVER_ERASE: begin
          fail_type = FAIL_OVER_ERASE;
          return 1;
        end
        RES_REPAIRED: begin
          fail_type = FAIL_OVER_ERASE_REPAIRED;
          return 1;
        end
        RES_TIMEOUT: begin
          fail_type = FAIL_TIMEOUT;
          return 1;
        end
        default: return 0;
      endcase
    endfunction

    static function bit end_sets_error(end_code_e code);
      return (code >= END_RESERVED_OP && code <= END_ZERO_TO_ONE) || code == END_TIMEOUT;
    endfunction

    // ERR_ADDR and LOG_ADDR word
    static function reg_data_t address_word(fail_record_t r, bit valid);
      return {valid, 3'b000, r.pulses, r.fail_type, r.op_index, r.macro, r.addr};
    endfunction

    function fail_record_t head();
      return (log.size() > 0) ? log[0] : '0;
    endfunction

    function reg_data_t reg_value(reg_addr_t address);
      fail_record_t h = head();
      case (address)
        REG_ERR_ADDR:  return address_word(err, err_valid);
        REG_ERR_DATA0: return snapshot_rdata[31:0];
        REG_ERR_DATA1: return snapshot_rdata[63:32];
        REG_ERR_DATA2: return {16'h0, snapshot_elem_id, snapshot_rdata[71:64]};
        REG_OVERFLOW:  return {saturated, 7'h0, overflow[23:0]};
        REG_LOG_ADDR:  return address_word(h, log.size() > 0);
        REG_LOG_DATA0: return h.rdata[31:0];
        REG_LOG_DATA1: return h.rdata[63:32];
        REG_LOG_DATA2: return {16'h0, h.elem_id, h.rdata[71:64]};
        REG_LOG_EXP0:  return h.expected[31:0];
        REG_LOG_EXP1:  return h.expected[63:32];
        REG_LOG_EXP2:  return {24'h0, h.expected[71:64]};
        default: begin
          int bin = int'(address) - int'(REG_HIST_BASE);
          if (bin >= 0 && bin < HIST_BINS) return hist[bin];
          return '0;
        end
      endcase
    endfunction

    function void step(diag_stim_t s);
      bit         raises;
      int         bin;
      fail_type_e fail_type;

      // Read port sees the state before the edge, except the histogram
      read_data = s.read ? reg_value(s.read_addr) : '0;
      if (s.read && s.read_addr == REG_ERR_ADDR) begin
        snapshot_rdata   = err.rdata;
        snapshot_elem_id = err.elem_id;
        if (pending_valid && pending_fail) meet_err_read_update++;
      end

      // Clear, then pop, then the record in flight
      if (pending_valid && pending_fail) begin
        if (s.clear && (log.size() == LOG_DEPTH)) meet_clear_count++;
        if (s.clear) meet_clear_push++;
        if (!s.clear && s.pop && log.size() == LOG_DEPTH) meet_push_pop_full++;
        if (!s.clear && s.pop && log.size() == 0) meet_push_pop_empty++;
      end
      if (s.clear) begin
        log.delete();
        overflow  = 0;
        saturated = 0;
        err_valid = 0;
      end else if (s.pop && log.size() > 0) begin
        void'(log.pop_front());
      end

      fail = 0;
      done = 0;
      if (pending_valid && pending_fail) begin
        fails_total++;
        if (log.size() < LOG_DEPTH) begin
          log.push_back(pending_record);
          fails_logged++;
        end else if (overflow < OVERFLOW_MAX) begin
          overflow++;
          fails_counted++;
        end else begin
          saturated = 1;
          fails_dropped++;
        end
        err       = pending_record;
        err_valid = 1;
        fail      = 1;
      end

      // Histogram
      if (s.hist_clear) begin
        if (pending_valid && pending_result.kind == RES_PROGRAM) meet_hist_clear_increment++;
        foreach (hist[b]) hist[b] = 0;
      end
      if (pending_valid && pending_result.kind == RES_PROGRAM) begin
        bin = pending_fail ? 0 : int'(pending_result.pulses);
        if (hist[bin] < COUNTER_MAX) hist[bin]++;
      end

      // Histogram reads see the bins as they stand after the edge
      if (s.read && int'(s.read_addr) >= int'(REG_HIST_BASE) &&
          int'(s.read_addr) < int'(REG_HIST_BASE) + HIST_BINS) begin
        read_data = hist[int'(s.read_addr)-int'(REG_HIST_BASE)];
      end

      // Element status
      if (s.start) error = 0;
      if (s.start || s.cont) halted = 0;
      if (pending_valid) begin
        raises = pending_fail && (pending_record.fail_type != FAIL_OVER_ERASE_REPAIRED);
        if (raises) error = 1;
        if (raises && s.halt_mode) begin
          halted = 1;
          halts++;
        end
        if (pending_result.kind == RES_END) begin
          halted    = 0;
          done      = 1;
          done_code = pending_result.end_code;
          if (end_sets_error(pending_result.end_code)) error = 1;
          ends++;
        end
      end

      // Record taken in this cycle
      busy = s.valid;
      pending_valid = s.valid;
      pending_result = s.result;
      pending_fail = s.valid && is_fail(s.result, fail_type);
      pending_record = '{
          macro: macro_t'(int'(s.macro) + macro_offset),
          addr: s.result.addr,
          elem_id: s.elem_id,
          op_index: s.result.op_index,
          fail_type: fail_type,
          pulses: s.result.pulses,
          rdata: s.result.rdata,
          expected: s.result.expected
      };
    endfunction

    // Empty when the outputs match the model
    function string compare(diag_outputs_t o);
      if (o.busy !== busy) return $sformatf("busy %b, model %b", o.busy, busy);
      if (o.log_count !== LOG_COUNT_W'(log.size()))
        return $sformatf("log count %0d, model %0d", o.log_count, log.size());
      if (o.saturated !== saturated)
        return $sformatf("saturated %b, model %b", o.saturated, saturated);
      if (o.error !== error) return $sformatf("error %b, model %b", o.error, error);
      if (o.halted !== halted) return $sformatf("halted %b, model %b", o.halted, halted);
      if (o.done !== done) return $sformatf("done %b, model %b", o.done, done);
      if (o.done && o.done_code !== done_code)
        return $sformatf("done code %0d, model %0d", o.done_code, done_code);
      if (o.fail !== fail) return $sformatf("fail %b, model %b", o.fail, fail);
      if (o.fail && o.fail_record !== err)
        return $sformatf("fail record %h, model %h", o.fail_record, err);
      if (o.read_data !== read_data)
        return $sformatf("read data %h, model %h", o.read_data, read_data);
      return "";
    endfunction

    function void report();
      $display("model: fails %0d, logged %0d, counted %0d, dropped %0d, halts %0d, ends %0d",
               fails_total, fails_logged, fails_counted, fails_dropped, halts, ends);
      $display("model: meetings push+pop full %0d, push+pop empty %0d, clear+push %0d",
               meet_push_pop_full, meet_push_pop_empty, meet_clear_push);
      $display("model: meetings clear+count %0d, hist clear+increment %0d, ERR read+update %0d",
               meet_clear_count, meet_hist_clear_increment, meet_err_read_update);
    endfunction
  endclass

endpackage
