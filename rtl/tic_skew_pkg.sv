// Signed-digit terms, adder tree depths and sum widths of the skew-correction filters.
package tic_skew_pkg;

  import tic_pkg::NUM_LANES;
  import tic_filter_pkg::*;

  typedef enum logic [2:0] {
    FILTER_D1,
    FILTER_D2,
    FILTER_D3,
    FILTER_D,
    FILTER_E2,
    FILTER_E3
  } filter_e;

  localparam int CSD_W = 33;  // digits of a 32-bit coefficient
  localparam int TERM_MAX = 1024;
  localparam int TREE_FANIN = 4;

  typedef logic [CSD_W-1:0] csd_mask_t;
  typedef logic [TERM_MAX-1:0] term_mask_t;

  // FILTER CONSTANTS
  function automatic int filter_half(filter_e kind);
    case (kind)
      FILTER_D1: return D1_HALF;
      FILTER_D2: return D2_HALF;
      FILTER_D3: return D3_HALF;
      FILTER_D:  return D_HALF;
      FILTER_E2: return E2_HALF;
      default:   return E3_HALF;
    endcase
  endfunction

  // k = 0 is the center tap, which only E2 has
  function automatic int filter_coef(filter_e kind, int k);
    if (k == 0) return (kind == FILTER_E2) ? E2_CENTER : 0;
    case (kind)
      FILTER_D1: return D1_COEF[k-1];
      FILTER_D2: return D2_COEF[k-1];
      FILTER_D3: return D3_COEF[k-1];
      FILTER_D:  return D_COEF[k-1];
      FILTER_E2: return E2_COEF[k-1];
      default:   return E3_COEF[k-1];
    endcase
  endfunction

  // whole beats of look-ahead, the same on the look-back side
  function automatic int filter_reach(filter_e kind);
    return (filter_half(kind) + NUM_LANES - 1) / NUM_LANES;
  endfunction

  // pairs are added for the even filter and subtracted for the odd ones
  function automatic logic filter_even(filter_e kind);
    return kind == FILTER_E2;
  endfunction

  // SIGNED DIGITS
  // Non-adjacent form, digit p is +1 in plus and -1 in minus.
  function automatic csd_mask_t csd_plus(int value);
    longint rest;
    csd_mask_t plus;
    rest = longint'(value);
    plus = '0;
    for (int p = 0; p < CSD_W; p++) begin
      if (rest[0]) begin
        if (!rest[1]) plus[p] = 1'b1;
        rest = rest[1] ? rest + 1 : rest - 1;
      end
      rest = rest >>> 1;
    end
    return plus;
  endfunction

  function automatic csd_mask_t csd_minus(int value);
    return csd_plus(-value);
  endfunction

  function automatic longint csd_value(int value);
    longint sum;
    csd_mask_t plus;
    csd_mask_t minus;
    plus  = csd_plus(value);
    minus = csd_minus(value);
    sum   = 0;
    for (int p = 0; p < CSD_W; p++) begin
      if (plus[p]) sum = sum + (longint'(1) <<< p);
      if (minus[p]) sum = sum - (longint'(1) <<< p);
    end
    return sum;
  endfunction

  function automatic int csd_digits(int value);
    return $countones(csd_plus(value)) + $countones(csd_minus(value));
  endfunction

  // TERMS
  // Term 0 is the rounding constant, then the digits of tap 0 to HALF from the lowest.
  function automatic int term_count(filter_e kind);
    int count;
    count = 1;
    for (int k = 0; k <= filter_half(kind); k++) count += csd_digits(filter_coef(kind, k));
    return count;
  endfunction

  function automatic int term_base(filter_e kind, int k);
    int index;
    index = 1;
    for (int i = 0; i < k; i++) index += csd_digits(filter_coef(kind, i));
    return index;
  endfunction

  function automatic term_mask_t term_negate(filter_e kind);
    term_mask_t negate;
    csd_mask_t plus;
    csd_mask_t minus;
    int index;
    negate = '0;
    index  = 1;
    for (int k = 0; k <= filter_half(kind); k++) begin
      plus  = csd_plus(filter_coef(kind, k));
      minus = csd_minus(filter_coef(kind, k));
      for (int p = 0; p < CSD_W; p++) begin
        if (minus[p]) negate[index] = 1'b1;
        if (plus[p] || minus[p]) index++;
      end
    end
    return negate;
  endfunction

  function automatic logic csd_exact(filter_e kind);
    for (int k = 0; k <= filter_half(kind); k++) begin
      if (csd_value(filter_coef(kind, k)) != longint'(filter_coef(kind, k))) return 1'b0;
    end
    return 1'b1;
  endfunction

  // WIDTHS AND DEPTHS
  function automatic int larger(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int tree_depth(int count);
    int depth;
    int left;
    depth = 0;
    left  = count;
    while (left > 1) begin
      left = (left + TREE_FANIN - 1) / TREE_FANIN;
      depth++;
    end
    return depth;
  endfunction

  function automatic int filter_depth(filter_e kind);
    return tree_depth(term_count(kind));
  endfunction

  function automatic longint magnitude(int value);
    return (value < 0) ? -longint'(value) : longint'(value);
  endfunction

  // Each pair is at most 2^(in_w - 1) times two, the center and the rounding once.
  function automatic int sum_width(filter_e kind, int in_w);
    longint weight;
    weight = 2;
    for (int k = 0; k <= filter_half(kind); k++) begin
      weight += ((k == 0) ? 1 : 2) * magnitude(filter_coef(kind, k));
    end
    return in_w + $clog2(weight);
  endfunction

endpackage
