// Pilot unit model

class imt_crx_pilot_model;
  localparam int RING = 8;
  localparam int AGREE = 0;
  localparam int SLIP = 1;
  localparam int DISAGREE = 2;
  localparam int PILOT_LEVEL = 3 * CRX_LVL / 2;

  // Delay line of phase-search words, index word mod RING
  int  line_i[2][RING][CRX_SYMS];
  int  line_q[2][RING][CRX_SYMS];
  bit [CRX_WFLAG_W-1:0] line_flags[RING];
  bit  line_outlier[RING];
  int  line_tag[RING];
  int  words_in;

  // Local settings
  int  margin;
  int  confirm;

  // Lane result: pilot lane and delay of each output, common lane
  int  lane[2];
  int  delay[2];
  int  common;
  int  skew;

  // Lane search
  int  search_count;
  longint lane_sum[2][CRX_SYMS];
  bit  search_pass;
  int  search_lane[2];

  // PRBS checkers, h = 4 poly + rotation
  bit [6:0] check_reg[2][8];
  int  check_taken[2][8];
  int  check_run[2][8];
  bit  out_locked[2];
  int  out_poly[2];
  int  out_rot[2];
  bit [6:0] generator[2];

  // Tracker per pilot, index pilot mod RING
  int  quad_at[2][RING];
  int  pair_before[2];
  int  pair_after[2];
  bit  restart_pending;
  int  decision_at[2][RING];
  bit [1:0] predicted_at[2][RING];

  // Status
  int  rot_status[2];
  int  poly_status[2];
  bit  swap;

  // Released word
  int  rel_tag;
  int  rel_lane;
  crx_sym_word_t rel_word;
  bit [CRX_SYMS-1:0] rel_erase;

  // Feedback per equalizer output
  int  fb_quad[2];
  bit  fb_dd[2];
  int  fb_lane[2];
  bit [1:0] fb_pilot[2];

  // Events
  bit [CRX_WFLAG_W-1:0] ev_flags;
  bit  ev_lane_ok;
  bit  ev_lane_fail;
  bit  ev_sync_ok;
  bit  ev_singular;
  bit  ev_disagree;
  bit  ev_slip;

  function new();
    reset();
  endfunction

  function void reset();
    for (int p = 0; p < 2; p++)
      for (int r = 0; r < RING; r++) begin
        for (int j = 0; j < CRX_SYMS; j++) begin
          line_i[p][r][j] = 0;
          line_q[p][r][j] = 0;
        end
        quad_at[p][r] = 0;
        decision_at[p][r] = AGREE;
        predicted_at[p][r] = 0;
      end
    for (int r = 0; r < RING; r++) begin
      line_flags[r] = 0;
      line_outlier[r] = 0;
      line_tag[r] = 0;
    end
    words_in = 0;
    margin = 0;
    confirm = 2;
    search_count = 0;
    search_pass = 0;
    restart_pending = 0;
    restart();
    clear_checkers();
  endfunction

  // acq_restart: lane result, status, quadrants and polys
  function void restart();
    for (int p = 0; p < 2; p++) begin
      lane[p] = 0;
      delay[p] = 0;
      rot_status[p] = 0;
      poly_status[p] = 0;
      pair_before[p] = 0;
      pair_after[p] = 0;
      for (int r = 0; r < RING; r++) quad_at[p][r] = 0;
    end
    common = 0;
    skew = 0;
    swap = 0;
  endfunction

  // acq_restart: acts at the end of the next release, which still uses the old values
  function void request_restart();
    restart_pending = 1;
  endfunction

  function void clear_checkers();
    for (int p = 0; p < 2; p++) begin
      for (int h = 0; h < 8; h++) begin
        check_reg[p][h] = 0;
        check_taken[p][h] = 0;
        check_run[p][h] = 0;
      end
      out_locked[p] = 0;
      out_poly[p] = 0;
      out_rot[p] = 0;
      generator[p] = 0;
    end
  endfunction

  // Corner index of a pilot, -1 when it is not at the outer level in both dimensions
  static function int corner(int value_i, int value_q);
    int c;
    if (value_i < 0) c = value_q < 0 ? 2 : 1;
    else c = value_q < 0 ? 3 : 0;
    return c;
  endfunction

  // A pilot counts when both parts reach 1.5 L, below the decision level on purpose
  static function bit pilot_valid(int value_i, int value_q);
    return (value_i >= PILOT_LEVEL || value_i <= -PILOT_LEVEL) && (value_q >= PILOT_LEVEL || value_q <= -PILOT_LEVEL);
  endfunction

  // Pilot bits {b_I, b_Q} of a corner and back
  static function bit [1:0] corner_bits(int c);
    case (c & 3)
      0: return 2'b00;
      1: return 2'b10;
      2: return 2'b11;
      default: return 2'b01;
    endcase
  endfunction

  static function int bits_corner(bit [1:0] bits);
    case (bits)
      2'b00: return 0;
      2'b10: return 1;
      2'b11: return 2;
      default: return 3;
    endcase
  endfunction

  // Next pilot {b_I, b_Q} predicted from a seven-bit state
  static function bit [1:0] predict(bit [6:0] state, int poly);
    if (poly == 0) return {state[5] ^ state[6], state[4] ^ state[5]};
    return {state[2] ^ state[6], state[1] ^ state[5]};
  endfunction

  // State after a pilot
  static function bit [6:0] shift_in(bit [6:0] state, bit [1:0] bits);
    return {state[4:0], bits};
  endfunction

  static function bit [6:0] advance(bit [6:0] state, int poly);
    return shift_in(state, predict(state, poly));
  endfunction

  // Turn a symbol by exp(-i pi q / 2)
  static function void turn(int in_i, int in_q, int q, output int out_i, output int out_q);
    case (q & 3)
      0: begin
        out_i = in_i;
        out_q = in_q;
      end
      1: begin
        out_i = in_q;
        out_q = crx_sat(-in_i, CRX_SYM_MAX);
      end
      2: begin
        out_i = crx_sat(-in_i, CRX_SYM_MAX);
        out_q = crx_sat(-in_q, CRX_SYM_MAX);
      end
      default: begin
        out_i = crx_sat(-in_q, CRX_SYM_MAX);
        out_q = in_i;
      end
    endcase
  endfunction

  // Aligned pilot of output p in aligned word k
  function void aligned_pilot(int p, int k, output int value_i, output int value_q);
    int raw;
    raw = k - ((lane[p] + delay[p] >= CRX_SYMS) ? 1 : 0);
    value_i = line_i[p][raw&(RING-1)][lane[p]];
    value_q = line_q[p][raw&(RING-1)][lane[p]];
  endfunction

  // Rotation of aligned pilot k against its prediction, minus the quadrant, for a valid or a weak pilot
  function int pilot_error(int p, int k, bit [1:0] predicted, int quadrant);
    int value_i;
    int value_q;
    aligned_pilot(p, k, value_i, value_q);
    return (corner(value_i, value_q) - bits_corner(predicted) - quadrant) & 3;
  endfunction

  function bit aligned_valid(int p, int k);
    int value_i;
    int value_q;
    aligned_pilot(p, k, value_i, value_q);
    return pilot_valid(value_i, value_q);
  endfunction

  // Region k erased by the decisions around it
  function bit region_erased(int k);
    for (int p = 0; p < 2; p++)
      if (decision_at[p][k&(RING-1)] != AGREE || decision_at[p][(k-1)&(RING-1)] == DISAGREE) return 1;
    return 0;
  endfunction

  // Store one word of the phase search
  function void store(const ref crx_sym_word_t in_word, input bit outlier_x, input bit outlier_y);
    int slot;
    slot = words_in & (RING - 1);
    for (int j = 0; j < CRX_SYMS; j++) begin
      line_i[0][slot][j] = in_word.xi[j];
      line_q[0][slot][j] = in_word.xq[j];
      line_i[1][slot][j] = in_word.yi[j];
      line_q[1][slot][j] = in_word.yq[j];
    end
    line_flags[slot] = in_word.flags;
    line_outlier[slot] = outlier_x || outlier_y;
    line_tag[slot] = in_word.tag;
    words_in++;
  endfunction

  // Lane search step at a LANE release; arriving is the word just stored
  function void lane_search(int arriving);
    int slot;
    longint best_sum;
    longint second_sum;
    int best[2];
    bit pass[2];
    int shift;
    slot = arriving & (RING - 1);
    if (search_count < CRX_LANE_WORDS)
      for (int p = 0; p < 2; p++)
        for (int j = 0; j < CRX_SYMS; j++) begin
          if (search_count == 0) lane_sum[p][j] = 0;
          lane_sum[p][j] += line_i[p][slot][j] * line_i[p][slot][j] + line_q[p][slot][j] * line_q[p][slot][j];
        end

    // Pick each output's best lane after the last sum
    if (search_count == CRX_LANE_WORDS - 1) begin
      for (int p = 0; p < 2; p++) begin
        best[p] = 0;
        for (int j = 1; j < CRX_SYMS; j++) if (lane_sum[p][j] > lane_sum[p][best[p]]) best[p] = j;
        second_sum = -1;
        for (int j = 0; j < CRX_SYMS; j++) if (j != best[p] && lane_sum[p][j] > second_sum) second_sum = lane_sum[p][j];
        best_sum = lane_sum[p][best[p]];
        pass[p] = 64 * best_sum > (64 + margin) * second_sum;
      end
      search_lane[0] = best[0];
      search_lane[1] = best[1];
      shift = (best[1] - best[0] + CRX_SYMS) % CRX_SYMS;
      search_pass = pass[0] && pass[1] && (shift <= CRX_ALIGN_MAX || shift >= CRX_SYMS - CRX_ALIGN_MAX);
    end

    // Report 40 releases later
    if (search_count == CRX_LANE_WORDS + 39) begin
      ev_lane_ok = search_pass;
      ev_lane_fail = !search_pass;
      search_count = 0;
    end else search_count++;
  endfunction

  // Take on a successful lane search from the next release
  function void apply_lane_result();
    int shift;
    shift = (search_lane[1] - search_lane[0] + CRX_SYMS) % CRX_SYMS;
    lane[0] = search_lane[0];
    lane[1] = search_lane[1];
    delay[0] = 0;
    delay[1] = 0;
    if (shift == 0) common = search_lane[0];
    else if (shift <= CRX_ALIGN_MAX) begin
      delay[0] = shift;
      common = search_lane[1];
    end else begin
      delay[1] = CRX_SYMS - shift;
      common = search_lane[0];
    end
    skew = delay[0] + delay[1];
  endfunction

  // PRBS checkers at a SYNC release w, fed with aligned pilot w+1
  function void sync_step(int w);
    int value_i;
    int value_q;
    bit valid;
    int c;
    bit [1:0] bits;
    bit [1:0] predicted;
    bit both_before;
    int winner;
    both_before = out_locked[0] && out_locked[1];
    for (int p = 0; p < 2; p++) begin
      aligned_pilot(p, w + 1, value_i, value_q);
      valid = pilot_valid(value_i, value_q);
      c = corner(value_i, value_q);

      // A waiting output checks its pilot against its generator, and a miss unlocks it
      if (out_locked[p]) begin
        predicted = predict(generator[p], out_poly[p]);
        if (valid && corner_bits(c - out_rot[p]) == predicted) begin
          generator[p] = shift_in(generator[p], predicted);
          continue;
        end
        out_locked[p] = 0;
        out_poly[p] = 0;
        out_rot[p] = 0;
        generator[p] = 0;
        for (int h = 0; h < 8; h++) begin
          check_reg[p][h] = 0;
          check_taken[p][h] = 0;
          check_run[p][h] = 0;
        end
      end
      winner = -1;
      for (int h = 0; h < 8; h++) begin
        bits = corner_bits(c - (h & 3));
        predicted = predict(check_reg[p][h], h >> 2);
        check_reg[p][h] = shift_in(check_reg[p][h], bits);
        if (valid && check_taken[p][h] >= 4 && bits == predicted) check_run[p][h]++;
        else check_run[p][h] = 0;
        if (check_taken[p][h] < 4) check_taken[p][h]++;
        if (check_run[p][h] >= CRX_SYNC_PILOTS && winner < 0) winner = h;
      end
      if (winner >= 0) begin
        out_locked[p] = 1;
        out_poly[p] = winner >> 2;
        out_rot[p] = winner & 3;
        generator[p] = check_reg[p][winner];
      end
    end

    // Both outputs locked for the first time
    if (!both_before && out_locked[0] && out_locked[1]) begin
      if (out_poly[0] != out_poly[1]) begin
        ev_sync_ok = 1;
        for (int p = 0; p < 2; p++) begin
          quad_at[p][w&(RING-1)] = out_rot[p];
          quad_at[p][(w+1)&(RING-1)] = out_rot[p];
          decision_at[p][w&(RING-1)] = AGREE;
          decision_at[p][(w+1)&(RING-1)] = AGREE;
          predicted_at[p][w&(RING-1)] = generator[p][3:2];
          predicted_at[p][(w+1)&(RING-1)] = generator[p][1:0];
          rot_status[p] = out_rot[p];
          poly_status[p] = out_poly[p];
        end
      end else begin
        ev_singular = 1;
        clear_checkers();
      end
    end
  endfunction

  // Confirming pilot at index k: it shows the rotation and is valid, or the next pilot is valid and shows it too
  static function bit confirms(int rotation, int error[4], bit valid[4], int k);
    return error[k] == rotation && (valid[k] || (valid[k+1] && error[k+1] == rotation));
  endfunction

  // Decision at pilot w+1 of a LOCKED release w
  function void track_step(int w);
    bit [6:0] state;
    bit [1:0] predicted[4];
    int error[4];
    bit valid[4];
    int quadrant;
    int decision;
    bit weak_guard;
    for (int p = 0; p < 2; p++) begin
      state = generator[p];
      for (int n = 0; n < 4; n++) begin
        predicted[n] = predict(state, out_poly[p]);
        state = shift_in(state, predicted[n]);
      end
      quadrant = quad_at[p][w&(RING-1)];
      for (int n = 0; n < 4; n++) begin
        error[n] = pilot_error(p, w + 1 + n, predicted[n], quadrant);
        valid[n] = aligned_valid(p, w + 1 + n);
      end

      // A weak pilot agrees only after an agreement or a slip and before a valid agreeing pilot, and is never a slip
      weak_guard = decision_at[p][w&(RING-1)] != DISAGREE && valid[1] && error[1] == 0;
      if (error[0] == 0 && (valid[0] || weak_guard)) decision = AGREE;
      else if (error[0] != 0 && valid[0] && (confirm < 2 || confirms(error[0], error, valid, 1)) &&
               (confirm < 3 || confirms(error[0], error, valid, 2)))
        decision = SLIP;
      else decision = DISAGREE;
      if (decision == SLIP) begin
        quadrant = (quadrant + error[0]) & 3;
        ev_slip = 1;
      end
      if (decision == DISAGREE) ev_disagree = 1;
      decision_at[p][(w+1)&(RING-1)] = decision;
      quad_at[p][(w+1)&(RING-1)] = quadrant;
      predicted_at[p][(w+1)&(RING-1)] = predicted[0];
      rot_status[p] = quadrant;
      generator[p] = advance(generator[p], out_poly[p]);
    end
  endfunction

  // Store word w+4 and release word w; state is acq_state in the release cycle
  function bit push(const ref crx_sym_word_t in_word, input bit outlier_x, input bit outlier_y, input int state,
                    const ref crx_cfg_t cfg);
    int w;
    bit locked;
    store(in_word, outlier_x, outlier_y);
    if (words_in <= CRX_PILOT_DELAY) return 0;
    w = words_in - 1 - CRX_PILOT_DELAY;
    locked = state == CRX_ST_LOCKED;
    ev_lane_ok = 0;
    ev_lane_fail = 0;
    ev_sync_ok = 0;
    ev_singular = 0;
    ev_disagree = 0;
    ev_slip = 0;
    if ((w & (CRX_COMMIT_WORDS - 1)) == 0) begin
      margin = cfg.lane_margin;
      confirm = cfg.slip_confirm == 0 ? 1 : cfg.slip_confirm;
    end

    // Lane search, checkers and tracker
    if (state == CRX_ST_LANE) lane_search(w + CRX_PILOT_DELAY);
    else search_count = 0;
    if (state == CRX_ST_SYNC) sync_step(w);
    else clear_checker_runs();
    if (locked) track_step(w);

    build_word(w, locked);
    build_feedback(w, locked);
    ev_flags = line_flags[w&(RING-1)];
    if (ev_lane_ok) apply_lane_result();

    // Move the quadrant pair, and take a sync's swap, for the next release
    if (locked || ev_sync_ok)
      for (int p = 0; p < 2; p++) begin
        pair_before[p] = quad_at[p][w&(RING-1)];
        pair_after[p] = quad_at[p][(w+1)&(RING-1)];
      end
    if (ev_sync_ok) swap = out_poly[0] == 1;
    if (restart_pending) begin
      restart();
      restart_pending = 0;
    end
    return 1;
  endfunction

  // Checkers and run counts clear outside SYNC; a locked generator keeps tracking
  function void clear_checker_runs();
    for (int p = 0; p < 2; p++)
      for (int h = 0; h < 8; h++) begin
        check_reg[p][h] = 0;
        check_taken[p][h] = 0;
        check_run[p][h] = 0;
      end
    out_locked[0] = 0;
    out_locked[1] = 0;
  endfunction

  function bit word_bad(int w);
    int slot;
    slot = w & (RING - 1);
    return line_flags[slot][CRX_WFLAG_LOS] || line_flags[slot][CRX_WFLAG_SAT] || line_outlier[slot];
  endfunction

  // Aligned, turned and swapped word w with its erase bits
  function void build_word(int w, bit locked);
    int slot;
    int prev;
    int raw_slot;
    int raw_lane;
    int quadrant;
    int value_i;
    int value_q;
    int out_p;
    bit erase_end;
    bit erase_start;
    bit erase_all;
    slot = w & (RING - 1);
    prev = (w - 1) & (RING - 1);
    for (int p = 0; p < 2; p++) begin
      out_p = swap ? 1 - p : p;
      for (int j = 0; j < CRX_SYMS; j++) begin
        if (j >= delay[p]) begin
          raw_slot = slot;
          raw_lane = j - delay[p];
        end else begin
          raw_slot = prev;
          raw_lane = CRX_SYMS + j - delay[p];
        end
        quadrant = j < common ? pair_before[p] : pair_after[p];
        turn(line_i[p][raw_slot][raw_lane], line_q[p][raw_slot][raw_lane], quadrant, value_i, value_q);
        if (out_p == 0) begin
          rel_word.xi[j] = value_i;
          rel_word.xq[j] = value_q;
        end else begin
          rel_word.yi[j] = value_i;
          rel_word.yq[j] = value_q;
        end
      end
    end
    rel_word.tag = line_tag[slot];
    rel_word.flags = line_flags[slot];
    rel_tag = line_tag[slot];
    rel_lane = common;

    // Erase bits
    erase_all = !locked || word_bad(w) || (skew != 0 && word_bad(w - 1));
    erase_end = erase_all || region_erased(w);
    erase_start = erase_all || region_erased(w + 1);
    for (int j = 0; j < CRX_SYMS; j++)
      rel_erase[j] = j < common ? erase_end : (j > common ? erase_start : (erase_end || erase_start));
  endfunction

  // Feedback for raw word w of each equalizer output
  function void build_feedback(int w, bit locked);
    int k;
    bit next_erased;
    bit [1:0] predicted;
    for (int p = 0; p < 2; p++) begin
      k = w + ((lane[p] + delay[p] >= CRX_SYMS) ? 1 : 0);
      fb_lane[p] = lane[p];
      fb_quad[p] = locked ? quad_at[p][k&(RING-1)] : 0;
      // Bit 0 carries b_I and bit 1 b_Q, the reading of the adaptation unit
      predicted = predicted_at[p][k&(RING-1)];
      fb_pilot[p] = locked ? {predicted[0], predicted[1]} : 2'b00;
      fb_dd[p] = 0;
      if (locked && !word_bad(w)) begin
        if (k == w) fb_dd[p] = !region_erased(w) && !region_erased(w + 1);
        else begin
          // Region w+2 counts as erased unless pilot w+2 would agree with the quadrant at pilot w+1
          next_erased = 0;
          for (int o = 0; o < 2; o++) begin
            bit [1:0] later;
            int quadrant;
            bit agrees;
            predicted = predict(generator[o], out_poly[o]);
            later = predict(shift_in(generator[o], predicted), out_poly[o]);
            quadrant = quad_at[o][(w+1)&(RING-1)];
            agrees = pilot_error(o, w + 2, predicted, quadrant) == 0 && (aligned_valid(o, w + 2) ||
                (decision_at[o][(w+1)&(RING-1)] != DISAGREE && aligned_valid(o, w + 3) &&
                 pilot_error(o, w + 3, later, quadrant) == 0));
            if (decision_at[o][(w+1)&(RING-1)] == DISAGREE || !agrees) next_erased = 1;
          end
          fb_dd[p] = !region_erased(w + 1) && !next_erased;
        end
      end
    end
  endfunction
endclass
