// =============================================================================
// tb_walk_model_pkg.sv: reference model of the March address walk
// =============================================================================

package tb_walk_model_pkg;

  import zmb_pkg::*;

  typedef int int_queue_t[$];
  typedef addr_t addr_queue_t[$];

  // ---------------------------------------------------------------------------
  // LFSR
  // ---------------------------------------------------------------------------
  function automatic int_queue_t lfsr_taps(int bits);
    case (bits)
      2:       return '{2, 1};
      3:       return '{3, 2};
      4:       return '{4, 3};
      5:       return '{5, 3};
      6:       return '{6, 5};
      7:       return '{7, 6};
      8:       return '{8, 6, 5, 4};
      9:       return '{9, 5};
      10:      return '{10, 7};
      11:      return '{11, 9};
      default: return {};
    endcase
  endfunction

  function automatic int lfsr_next(int bits, int state);
    int_queue_t taps;
    int         feedback;
    int         low;
    taps     = lfsr_taps(bits);
    feedback = 0;
    foreach (taps[i]) feedback ^= (state >> (taps[i] - 1)) & 1;
    low = state % (1 << (bits - 1));
    if (low == 0) feedback ^= 1;
    return low * 2 + feedback;
  endfunction

  // ---------------------------------------------------------------------------
  // Offset order inside one sector
  // ---------------------------------------------------------------------------
  // Returns an empty queue when the order is not a permutation of 0 .. 2^n-1
  function automatic int_queue_t offset_order(int bits, int mode, bit down);
    int_queue_t order;
    int_queue_t result;
    bit         seen   [int];
    int         state;
    state = 0;
    for (int i = 0; i < (1 << bits); i++) begin
      case (mode)
        1:       order.push_back(i ^ (i >> 1));
        2: begin
          order.push_back(state);
          state = lfsr_next(bits, state);
        end
        default: order.push_back(i);
      endcase
    end
    foreach (order[i]) begin
      if (seen.exists(order[i]) || order[i] < 0 || order[i] >= (1 << bits)) return {};
      seen[order[i]] = 1'b1;
    end
    if (mode == 2 && state != 0) return {};
    if (!down) return order;
    for (int i = order.size() - 1; i >= 0; i--) result.push_back(order[i]);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Whole walk
  // ---------------------------------------------------------------------------
  function automatic addr_queue_t walk(int row_bits, int col_bits, int first, int count, bit down,
                                       int mode, bit column_fast, bit sector_step);
    addr_queue_t result;
    int_queue_t  order;
    int          bits;
    int          sector;
    int          row;
    int          column;
    bits  = row_bits + col_bits;
    order = offset_order(bits, mode, down);
    for (int s = 0; s < count; s++) begin
      sector = down ? first + count - 1 - s : first + s;
      if (sector_step) begin
        result.push_back(addr_t'(sector << bits));
        continue;
      end
      foreach (order[i]) begin
        if (column_fast) begin
          column = order[i] % (1 << col_bits);
          row    = order[i] >> col_bits;
        end else begin
          row    = order[i] % (1 << row_bits);
          column = order[i] >> row_bits;
        end
        result.push_back(addr_t'((sector << bits) | (row << col_bits) | column));
      end
    end
    return result;
  endfunction

endpackage
