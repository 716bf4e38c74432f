// CONSTITUENT DECODER
class stn_siso_model;
  int k;
  int segments;  // engines, each owning one segment
  int w;  // segment length
  int nw;  // windows per segment
  bit max_log;
  int scale;

  // trellis
  int next_state[8][2];
  int parity[8][2];
  int input_into[8][2];  // input of the branch from 2*(s' & 3) + r3 into s'

  // boundary vectors of both decoders, 10-bit values
  protected int alpha_store[];  // [dec][t] alpha_{tW}, t = 1..3
  protected int beta_store[];  // [dec][t][w] beta at the first stage of window w

  // one half-iteration
  protected int alpha_all[];
  protected int norm[];
  protected int g_sys[];
  protected int l_par[];

  // early state decision, decided states of both decoders, -1 when undecided
  protected int decided[];  // [dec][stage]
  protected bit [7:0] possible_all[];  // P_k of this half-iteration
  protected bit word_gained[];  // [t][word] of this half-iteration
  protected bit [7:0] fwd_set[3][8];
  protected bit [7:0] bwd_set[3][8];
  int words;  // decided-state words per engine and decoder

  // statistics of the last half-iteration
  bit esd_active;  // the half-iteration made decisions
  int decided_new;  // stages accepted in it
  int decided_total;  // stages of the decoder decided after it
  int metric_stages[4];  // stages whose alpha was written and read, per engine
  int dstate_reads[4];  // decided-state words read, per engine
  int dstate_writes[4];  // decided-state words written, per engine
  int decided_bits;  // words written with the decoder's own decided bit
  int flagged_kept;  // flagged words passed on unchanged
  bit last_decided[4];  // last stage of the segment decided after it, per engine
  bit last_accepted[4];  // of them, accepted in it

  // Diagnostic only: with exchange clear, decided bits are not written, so no word is
  // ever flagged and decisions act through the forward metrics alone.
  bit exchange = 1'b1;
  bit keep_events = 1'b0;  // diagnostic record of the accepted decisions
  stn_esd_event events[$];
  protected int accepted_at[];  // [dec][stage] pass counter of the acceptance
  protected int pass_count = 0;

  // A radix-2 decode of fewer segments serves the radix-4 cross-check alone.
  function new(int k, bit max_log, int scale, int segments = 4);
    int a;
    int r1;
    int r2;
    int r3;
    if (segments != 2 && segments != 4) $fatal(1, "stn_siso_model: %0d segments", segments);
    if (k < 4 || k % 4 != 0) $fatal(1, "stn_siso_model: K %0d is not a multiple of 4", k);
    this.k = k;
    this.segments = segments;
    this.w = k / segments;
    this.nw = (this.w + WIN_LEN - 1) / WIN_LEN;
    this.max_log = max_log;
    this.scale = scale;
    alpha_store = new[2 * 4 * 8];
    beta_store = new[2 * 4 * nw * 8];
    alpha_all = new[k * 8];
    norm = new[k];
    g_sys = new[k];
    l_par = new[k];
    decided = new[2 * k];
    foreach (decided[i]) decided[i] = -1;
    accepted_at = new[2 * k];
    possible_all = new[k];
    words = (this.w + DSTATE_PER_WORD - 1) / DSTATE_PER_WORD;
    word_gained = new[4 * words];
    for (int s = 0; s < 8; s++) begin
      for (int steps = 1; steps <= 2; steps++) begin
        fwd_set[steps][s] = stn_esd_model::forward_set(s, steps);
        bwd_set[steps][s] = stn_esd_model::backward_set(s, steps);
      end
    end
    clear_statistics();

    for (int s = 0; s < 8; s++) begin
      r1 = (s >> 2) & 1;
      r2 = (s >> 1) & 1;
      r3 = s & 1;
      for (int u = 0; u < 2; u++) begin
        a = u ^ r2 ^ r3;
        next_state[s][u] = 4 * a + (s >> 1);
        parity[s][u] = a ^ r1 ^ r3;
      end
    end
    for (int sn = 0; sn < 8; sn++) begin
      for (int r = 0; r < 2; r++) begin
        r2 = sn & 1;
        input_into[sn][r] = (sn >> 2) ^ r2 ^ r;
      end
    end
  endfunction

  function void clear_statistics();
    esd_active = 1'b0;
    decided_new = 0;
    decided_total = 0;
    decided_bits = 0;
    flagged_kept = 0;
    for (int t = 0; t < 4; t++) begin
      metric_stages[t] = (t < segments) ? w : 0;
      dstate_reads[t] = 0;
      dstate_writes[t] = 0;
      last_decided[t] = 1'b0;
      last_accepted[t] = 1'b0;
    end
  endfunction

  function int last_of_segment(int t);
    return t * w + w - 1;
  endfunction

  // Decided state of a stage in stage order, -1 when undecided
  function int decided_state(int dec, int stage);
    return decided[dec * k + stage];
  endfunction

  // Decided-state word i of engine t as the memory holds it after the last half-iteration
  function bit [15:0] decided_word(int dec, int t, int i);
    int states[4];
    int local_index;
    for (int n = 0; n < 4; n++) begin
      local_index = DSTATE_PER_WORD * i + n;
      states[n] = (local_index < w) ? decided[dec * k + t * w + local_index] : -1;
    end
    return stn_esd_model::pack_word(states);
  endfunction

  // The last half-iteration wrote word i of engine t
  function bit word_written(int t, int i);
    return esd_active && word_gained[t * words + i];
  endfunction

  // ARITHMETIC
  static function int signed10(int x);
    return ((x & 1023) ^ 512) - 512;
  endfunction

  static function int sat(int x, int m);
    return (x > m) ? m : (x < -m) ? -m : x;
  endfunction

  static function int correction(int d);
    int magnitude;
    magnitude = (d < 0) ? -d : d;
    if (magnitude == 0) return 3;
    if (magnitude <= 3) return 2;
    if (magnitude <= 8) return 1;
    return 0;
  endfunction

  static function int max_mod(int x, int y);
    return (signed10(x - y) >= 0) ? x : y;
  endfunction

  function int maxs_mod(int x, int y);
    int d;
    int m;
    d = signed10(x - y);
    m = (d >= 0) ? x : y;
    if (!max_log) m = m + correction(d);
    return m & 1023;
  endfunction

  function int maxs_exact(int x, int y);
    int m;
    m = (x >= y) ? x : y;
    if (!max_log) m = m + correction(x - y);
    return m;
  endfunction

  function int gamma(int stage, int s, int u);
    return ((u == 0) ? g_sys[stage] : 0) + ((parity[s][u] == 0) ? l_par[stage] : 0);
  endfunction

  // beta_K from the three tail stages, X0 Z0 X1 Z1 X2 Z2
  static function void tail_vector(input int tail[6], output int beta[8]);
    int total[8];
    int best;
    int state;
    int r1;
    int r2;
    int r3;
    for (int s = 0; s < 8; s++) begin
      total[s] = 0;
      state = s;
      for (int i = 0; i < 3; i++) begin
        r1 = (state >> 2) & 1;
        r2 = (state >> 1) & 1;
        r3 = state & 1;
        if ((r2 ^ r3) == 0) total[s] += tail[2*i];
        if ((r1 ^ r3) == 0) total[s] += tail[2*i+1];
        state = state >> 1;
      end
    end
    best = total[0];
    for (int s = 1; s < 8; s++) if (total[s] > best) best = total[s];
    for (int s = 0; s < 8; s++) beta[s] = (total[s] - best) & 1023;
  endfunction

  // HALF-ITERATION
  function void half_iteration(int dec, bit first_job, bit first_dec,
      input int sys[], input int par[], input int apr[], input bit hard_prev[], input int tail[6],
      output int ext[], output bit hard[], output bit changed[]);
    bit none[];
    bit flag[];
    half_iteration_esd(dec, first_job, first_dec, 1'b0, 1'b0, 0, sys, par, apr, hard_prev, none, tail,
                       ext, hard, changed, flag);
  endfunction

  // With decide set the half-iteration runs early state decision with threshold
  // thresh. first_decide marks the decoder's first half-iteration with decisions,
  // which starts from no decided state. flag_prev holds the decided flags read
  // with the a-priori, and an empty array reads as all zero.
  virtual function void half_iteration_esd(int dec, bit first_job, bit first_dec, bit decide, bit first_decide,
      int thresh, input int sys[], input int par[], input int apr[], input bit hard_prev[],
      input bit flag_prev[], input int tail[6],
      output int ext[], output bit hard[], output bit changed[], output bit flag[]);
    int vec[8];
    int next_vec[8];
    int c[8];
    int tail_beta[8];
    int new_alpha[4*8];
    int new_beta[];
    int apriori;
    int base;
    int first;
    int last;
    int n;
    int s0;
    int dbase;
    int local_index;
    int state_m1;
    int state_m2;
    int state_p1;
    int state_p2;
    int choice;
    bit [7:0] set;
    bit flagged;
    bit hard_read;
    int own;

    if (dec < 0 || dec > 1) $fatal(1, "stn_siso_model: decoder %0d", dec);
    if (sys.size() != k || par.size() != k || apr.size() != k || hard_prev.size() != k)
      $fatal(1, "stn_siso_model: inputs must hold K = %0d stages", k);
    if (flag_prev.size() != 0 && flag_prev.size() != k)
      $fatal(1, "stn_siso_model: decided flags must hold K = %0d stages", k);
    if (first_decide && !decide) $fatal(1, "stn_siso_model: first half-iteration with decisions but none made");

    // decided states
    clear_statistics();
    esd_active = decide;
    dbase = dec * k;
    pass_count++;
    events.delete();
    if (first_decide) for (int stage = 0; stage < k; stage++) decided[dbase + stage] = -1;
    // Only words that already hold a decision of this job are read
    if (decide) begin
      foreach (word_gained[i]) word_gained[i] = 1'b0;
      for (int t = 0; t < segments; t++) begin
        for (int i = 0; i < words; i++) begin
          for (int stage = t * w + DSTATE_PER_WORD * i;
               stage < t * w + DSTATE_PER_WORD * (i + 1) && stage < (t + 1) * w; stage++) begin
            if (decided[dbase + stage] >= 0) begin
              dstate_reads[t]++;
              break;
            end
          end
        end
      end
    end

    // branch inputs
    for (int j = 0; j < k; j++) begin
      if (sys[j] < -CH_MAX || sys[j] > CH_MAX || par[j] < -CH_MAX || par[j] > CH_MAX)
        $fatal(1, "stn_siso_model: channel value out of range at stage %0d", j);
      // the first half-iteration of a job ignores whatever the memory holds
      if (!first_job && (apr[j] < -EXT_MAX || apr[j] > EXT_MAX))
        $fatal(1, "stn_siso_model: a-priori value out of range at stage %0d", j);
      apriori = first_job ? 0 : apr[j];
      g_sys[j] = sat(sys[j] + apriori, SYS_APR_MAX);
      l_par[j] = par[j];
    end
    ext = new[k];
    hard = new[k];
    changed = new[k];
    flag = new[k];
    new_beta = new[4 * nw * 8];
    tail_vector(tail, tail_beta);

    // FORWARD
    for (int t = 0; t < segments; t++) begin
      for (int s = 0; s < 8; s++) begin
        if (t == 0) vec[s] = (s == 0) ? 0 : (MET_FLOOR & 1023);
        else if (first_dec) vec[s] = 0;
        else vec[s] = alpha_store[(dec * 4 + t) * 8 + s];
      end
      for (int stage = t * w; stage < (t + 1) * w; stage++) begin
        base = stage * 8;
        for (int s = 0; s < 8; s++) alpha_all[base + s] = vec[s];

        // possible states and decision
        if (decide) begin
          local_index = stage - t * w;
          state_m2 = (local_index >= 2) ? decided[dbase + stage - 2] : -1;
          state_m1 = (local_index >= 1) ? decided[dbase + stage - 1] : -1;
          // the known start state 0 of stage 0 is a decided neighbour of stages 1 and 2
          if (stage == 1) state_m1 = 0;
          if (stage == 2) state_m2 = 0;
          state_p1 = (local_index + 1 < w) ? decided[dbase + stage + 1] : -1;
          state_p2 = (local_index + 2 < w) ? decided[dbase + stage + 2] : -1;
          set = 8'hFF;
          if (state_m2 >= 0) set &= fwd_set[2][state_m2];
          if (state_m1 >= 0) set &= fwd_set[1][state_m1];
          if (state_p1 >= 0) set &= bwd_set[1][state_p1];
          if (state_p2 >= 0) set &= bwd_set[2][state_p2];
          possible_all[stage] = set;
          if (local_index >= 2 && decided[dbase + stage] < 0) begin
            choice = stn_esd_model::candidate(vec, thresh);
            if (choice >= 0 && set[choice]) begin
              if (keep_events) record_event(stage, choice, vec, set, '{state_m2, state_m1, state_p1, state_p2},
                                            apr[stage], !first_job && flag_prev.size() != 0 && flag_prev[stage],
                                            !first_job && hard_prev[stage], dbase);
              accepted_at[dbase + stage] = pass_count;
              decided[dbase + stage] = choice;
              decided_new++;
              word_gained[t * words + local_index / DSTATE_PER_WORD] = 1'b1;
            end
          end
        end
        for (int sn = 0; sn < 8; sn++) begin
          s0 = 2 * (sn & 3);
          c[sn] = maxs_mod(vec[s0] + gamma(stage, s0, input_into[sn][0]),
                           vec[s0 + 1] + gamma(stage, s0 + 1, input_into[sn][1]));
        end
        n = max_mod(max_mod(max_mod(c[0], c[1]), max_mod(c[2], c[3])),
                    max_mod(max_mod(c[4], c[5]), max_mod(c[6], c[7])));
        norm[stage] = n;
        for (int sn = 0; sn < 8; sn++) vec[sn] = (c[sn] - n) & 1023;
      end
      if (t < segments - 1) for (int s = 0; s < 8; s++) new_alpha[(t + 1) * 8 + s] = vec[s];
    end

    // BACKWARD AND EXTRINSIC
    for (int t = 0; t < segments; t++) begin
      for (int win = 0; win < nw; win++) begin
        first = t * w + WIN_LEN * win;
        last = t * w + ((WIN_LEN * win + WIN_LEN - 1 < w - 1) ? WIN_LEN * win + WIN_LEN - 1 : w - 1);
        for (int s = 0; s < 8; s++) begin
          if (win < nw - 1) vec[s] = first_dec ? 0 : beta_store[((dec * 4 + t) * nw + win + 1) * 8 + s];
          else if (t < segments - 1) vec[s] = first_dec ? 0 : beta_store[((dec * 4 + t + 1) * nw) * 8 + s];
          else vec[s] = tail_beta[s];
        end
        for (int stage = last; stage >= first; stage--) begin
          hard_read = first_job ? 1'b0 : hard_prev[stage];
          flagged = !first_job && flag_prev.size() != 0 && flag_prev[stage];
          extrinsic(stage, vec, first_job, hard_read, decide ? decided[dbase + stage] : -1,
                    decide ? possible_all[stage] : 8'hFF, ext[stage], hard[stage], changed[stage]);

          // output word by precedence
          own = -1;
          if (decide && exchange && stage < last_of_segment(t) && decided[dbase + stage] >= 0
              && decided[dbase + stage + 1] >= 0)
            own = int'(stn_esd_model::decided_bit(decided[dbase + stage], decided[dbase + stage + 1]));
          if (own >= 0) begin
            ext[stage] = (own != 0) ? -EXT_MAX : EXT_MAX;
            hard[stage] = own[0];
            flag[stage] = 1'b1;
            decided_bits++;
          end else if (flagged) begin
            ext[stage] = apr[stage];
            hard[stage] = hard_read;
            flag[stage] = 1'b1;
            flagged_kept++;
          end
          changed[stage] = first_job ? 1'b1 : (hard[stage] != hard_read);
          for (int s = 0; s < 8; s++) begin
            next_vec[s] = (maxs_mod(vec[next_state[s][0]] + gamma(stage, s, 0),
                                    vec[next_state[s][1]] + gamma(stage, s, 1)) - norm[stage]) & 1023;
          end
          vec = next_vec;
        end
        for (int s = 0; s < 8; s++) new_beta[(t * nw + win) * 8 + s] = vec[s];
      end
    end

    // STATISTICS
    for (int t = 0; t < segments; t++) begin
      metric_stages[t] = w;
      if (!decide) continue;
      for (int stage = t * w; stage < (t + 1) * w; stage++) if (decided[dbase + stage] >= 0) metric_stages[t]--;
      for (int i = 0; i < words; i++) if (word_gained[t * words + i]) dstate_writes[t]++;
      last_decided[t] = decided[dbase + last_of_segment(t)] >= 0;
      last_accepted[t] = last_decided[t] && accepted_at[dbase + last_of_segment(t)] == pass_count;
    end
    if (decide) for (int stage = 0; stage < k; stage++) if (decided[dbase + stage] >= 0) decided_total++;

    // KEEP BOUNDARIES
    for (int i = 8; i < segments * 8; i++) alpha_store[dec * 4 * 8 + i] = new_alpha[i];
    for (int i = 0; i < 4 * nw * 8; i++) beta_store[dec * 4 * nw * 8 + i] = new_beta[i];
  endfunction

  protected function void record_event(int stage, int state, input int vec[8], bit [7:0] set,
      input int neighbour[4], int apriori, bit flagged, bit hard_read, int dbase);
    stn_esd_event event_record = new();
    event_record.stage = stage;
    event_record.state = state;
    event_record.margin = -1024;
    for (int s = 0; s < 8; s++)
      if (s != state && signed10(vec[s]) > event_record.margin) event_record.margin = signed10(vec[s]);
    event_record.possible = set;
    event_record.neighbour = neighbour;
    for (int back = 1; back <= 2; back++)
      event_record.this_pass[2 - back] = neighbour[2 - back] >= 0 && accepted_at[dbase + stage - back] == pass_count;
    event_record.apriori = apriori;
    event_record.flagged = flagged;
    event_record.hard_read = hard_read;
    events.push_back(event_record);
  endfunction

  // Extrinsic, hard decision and changed flag of one stage from alpha_k and beta_{k+1}
  protected function void extrinsic(int stage, input int beta_next[8], bit first_job, bit hard_prev,
      int fixed_state, bit [7:0] possible_set, output int ext, output bit hard, output bit changed);
    int alpha[8];
    for (int s = 0; s < 8; s++) begin
      alpha[s] = signed10(alpha_all[stage * 8 + s]);
      // forward metrics as the backward unit sees them under early state decision
      if (fixed_state >= 0) alpha[s] = (s == fixed_state) ? 0 : MET_FLOOR;
      else if (!possible_set[s] && alpha[s] > MET_FLOOR) alpha[s] = MET_FLOOR;
    end
    bit_llr(stage, alpha, beta_next, first_job, hard_prev, ext, hard, changed);
  endfunction

  // The same from the signed forward metrics the backward unit uses
  protected function void bit_llr(int stage, input int alpha[8], input int beta_next[8], bit first_job,
      bit hard_prev, output int ext, output bit hard, output bit changed);
    int lambda[2][8];
    int best[2];
    int le;
    for (int s = 0; s < 8; s++) begin
      for (int u = 0; u < 2; u++) begin
        lambda[u][s] = alpha[s]
                     + ((parity[s][u] == 0) ? l_par[stage] : 0)
                     + signed10(beta_next[next_state[s][u]] - beta_next[0]);
      end
    end
    for (int u = 0; u < 2; u++) begin
      best[u] = maxs_exact(maxs_exact(maxs_exact(lambda[u][0], lambda[u][1]),
                                      maxs_exact(lambda[u][2], lambda[u][3])),
                           maxs_exact(maxs_exact(lambda[u][4], lambda[u][5]),
                                      maxs_exact(lambda[u][6], lambda[u][7])));
    end
    le = best[0] - best[1];
    if (le < -2048 || le > 2047) $fatal(1, "stn_siso_model: extrinsic sum %0d beyond 12 bits", le);
    ext = max_log ? sat((le * scale + 8) >>> 4, EXT_MAX) : sat(le, EXT_MAX);
    hard = (g_sys[stage] + le < 0);
    changed = first_job ? 1'b1 : (hard != hard_prev);
  endfunction
endclass
