// RADIX-4 CONSTITUENT DECODER
class stn_siso_r4_model extends stn_siso_model;
  // DECIDED-STATE MEMORY
  // The RAM and its used flags persist between jobs, as in the block, so a
  // job sees whatever an earlier one left.
  static bit [15:0] memory[2][2 * DSTATE_WORDS];  // [engine][384 d + i]
  static bit used[2][2 * DSTATE_WORDS];
  static bit log_reads = 1'b0;
  static int read_log[$];  // engine * 1024 + address of every word read

  // largest compared difference of the recursions and lowest odd-stage alpha since the last clear
  static int max_difference = 0;
  static int min_odd_alpha = 0;

  // paths of a step, forward into s and backward out of p
  int path_from[8][4];
  int path_via[8][4];
  int path_u[8][4][2];
  int path_to[8][4];
  int path_to_via[8][4];

  protected int step_norm[];  // n_k by even stage

  function new(int k, bit max_log, int scale);
    int q;
    super.new(k, max_log, scale, 2);
    if (k % 8 != 0) $fatal(1, "stn_siso_r4_model: K %0d is not a multiple of 8", k);
    words = (w + 2 * DSTATE_PER_WORD - 1) / (2 * DSTATE_PER_WORD);
    word_gained = new[2 * words];
    step_norm = new[k];
    for (int s = 0; s < 8; s++) begin
      for (int m = 0; m < 4; m++) begin
        path_from[s][m] = 4 * (s & 1) + m;
        path_via[s][m] = 2 * (s & 3) + (m >> 1);
        path_u[s][m][0] = ((s >> 1) ^ (m >> 1) ^ m) & 1;
        path_u[s][m][1] = ((s >> 2) ^ (s >> 0) ^ (m >> 1)) & 1;
        q = next_state[s][m >> 1];
        path_to_via[s][m] = q;
        path_to[s][m] = next_state[q][m & 1];
      end
    end
  endfunction

  static function void reset_memory();
    foreach (used[t, i]) used[t][i] = 1'b0;
  endfunction

  // Every word of both engines decided in a random state with its used flag set
  static function void fill_memory(stn_rng rng);
    foreach (memory[t, i]) begin
      memory[t][i] = 16'(rng.next32()) | 16'h8888;
      used[t][i] = 1'b1;
    end
  endfunction

  function bit [15:0] decided_word(int dec, int t, int i);
    return memory[t][DSTATE_WORDS * dec + i];
  endfunction

  function bit decision_stage(int t, int stage);
    int local_index;
    local_index = stage - t * w;
    return local_index >= 2 && local_index <= w - 2 && local_index % 2 == 0;
  endfunction

  // COMPARISONS
  // Metrics of the recursions are kept as unreduced integers whose low ten bits
  // are the stored values, so each modular comparison is also checked against
  // the true difference.
  protected function bit first_wins(int x, int y);
    int difference;
    difference = (x > y) ? x - y : y - x;
    // checked only on a new largest value, which covers every comparison at less cost
    if (difference > max_difference) begin
      max_difference = difference;
      assert (difference < 512)
      else $error("stn_siso_r4_model: compared difference %0d wraps at K %0d", difference, k);
    end
    return signed10(x - y) >= 0;
  endfunction

  protected function int maxs_checked(int x, int y);
    int m;
    m = first_wins(x, y) ? x : y;
    if (!max_log) m = m + correction(signed10(x - y));
    return m;
  endfunction

  protected function int max8_checked(input int v[8]);
    int m[4];
    for (int i = 0; i < 4; i++) m[i] = first_wins(v[2*i], v[2*i+1]) ? v[2*i] : v[2*i+1];
    m[0] = first_wins(m[0], m[1]) ? m[0] : m[1];
    m[2] = first_wins(m[2], m[3]) ? m[2] : m[3];
    return first_wins(m[0], m[2]) ? m[0] : m[2];
  endfunction

  // branch metric of the stage by input and parity
  protected function void branch_table(int stage, output int g[2][2]);
    for (int u = 0; u < 2; u++)
      for (int p = 0; p < 2; p++) g[u][p] = ((u == 0) ? g_sys[stage] : 0) + ((p == 0) ? l_par[stage] : 0);
  endfunction

  // RADIX-4 STEPS
  protected function void forward_step(int stage, input int alpha[8], output int c[8]);
    int g0[2][2];
    int g1[2][2];
    int v[4];
    int p;
    int q;
    branch_table(stage, g0);
    branch_table(stage + 1, g1);
    for (int s = 0; s < 8; s++) begin
      for (int m = 0; m < 4; m++) begin
        p = path_from[s][m];
        q = path_via[s][m];
        v[m] = alpha[p] + g0[path_u[s][m][0]][parity[p][path_u[s][m][0]]]
                        + g1[path_u[s][m][1]][parity[q][path_u[s][m][1]]];
      end
      c[s] = maxs_checked(maxs_checked(v[0], v[1]), maxs_checked(v[2], v[3]));
    end
  endfunction

  protected function void backward_step(int stage, input int beta[8], output int b[8]);
    int g0[2][2];
    int g1[2][2];
    int v[4];
    int q;
    branch_table(stage, g0);
    branch_table(stage + 1, g1);
    for (int p = 0; p < 8; p++) begin
      for (int m = 0; m < 4; m++) begin
        q = path_to_via[p][m];
        v[m] = beta[path_to[p][m]] + g0[m >> 1][parity[p][m >> 1]] + g1[m & 1][parity[q][m & 1]];
      end
      b[p] = maxs_checked(maxs_checked(v[0], v[1]), maxs_checked(v[2], v[3])) - step_norm[stage];
    end
  endfunction

  // ODD STAGE
  // alpha_{k+1} from A_k with exact comparisons, normalized to a largest value of 0
  protected function void odd_alpha(int stage, input int a[8], output int alpha[8]);
    int g[2][2];
    int s0;
    int top;
    branch_table(stage, g);
    for (int sn = 0; sn < 8; sn++) begin
      s0 = 2 * (sn & 3);
      alpha[sn] = maxs_exact(a[s0] + g[input_into[sn][0]][parity[s0][input_into[sn][0]]],
                             a[s0 + 1] + g[input_into[sn][1]][parity[s0 + 1][input_into[sn][1]]]);
    end
    top = alpha[0];
    for (int s = 1; s < 8; s++) if (alpha[s] > top) top = alpha[s];
    for (int s = 0; s < 8; s++) begin
      alpha[s] = alpha[s] - top;
      if (alpha[s] < min_odd_alpha) min_odd_alpha = alpha[s];
    end
  endfunction

  // beta_{k+1} from beta_{k+2}, with no term subtracted
  protected function void odd_beta(int stage, input int beta[8], output int b[8]);
    int g[2][2];
    branch_table(stage, g);
    for (int s = 0; s < 8; s++) begin
      b[s] = maxs_checked(beta[next_state[s][0]] + g[0][parity[s][0]],
                          beta[next_state[s][1]] + g[1][parity[s][1]]);
    end
  endfunction

  // A_k, the signed stage-k vector of the backward unit
  protected function void stage_vector(int stage, int fixed_state, bit [7:0] possible_set, output int a[8]);
    for (int s = 0; s < 8; s++) begin
      a[s] = signed10(alpha_all[stage * 8 + s]);
      if (fixed_state >= 0) a[s] = (s == fixed_state) ? 0 : MET_FLOOR;
      else if (!possible_set[s] && a[s] > MET_FLOOR) a[s] = MET_FLOOR;
    end
  endfunction

  // HALF-ITERATION
  virtual function void half_iteration_esd(int dec, bit first_job, bit first_dec, bit decide, bit first_decide,
      int thresh, input int sys[], input int par[], input int apr[], input bit hard_prev[],
      input bit flag_prev[], input int tail[6],
      output int ext[], output bit hard[], output bit changed[], output bit flag[]);
    int vec[8];
    int next_vec[8];
    int odd_vec[8];
    int a_vec[8];
    int tail_beta[8];
    int new_alpha[8];
    int new_beta[];
    int states[4];
    int apriori;
    int base_address;
    int first;
    int last;
    int dbase;
    int local_index;
    int choice;
    int own[2];
    int stage;
    bit [7:0] set;

    if (dec < 0 || dec > 1) $fatal(1, "stn_siso_r4_model: decoder %0d", dec);
    if (sys.size() != k || par.size() != k || apr.size() != k || hard_prev.size() != k)
      $fatal(1, "stn_siso_r4_model: inputs must hold K = %0d stages", k);
    if (flag_prev.size() != 0 && flag_prev.size() != k)
      $fatal(1, "stn_siso_r4_model: decided flags must hold K = %0d stages", k);
    if (first_decide && !decide) $fatal(1, "stn_siso_r4_model: first half-iteration with decisions but none made");

    // DECIDED STATES OF EARLIER PASSES
    clear_statistics();
    esd_active = decide;
    dbase = dec * k;
    base_address = DSTATE_WORDS * dec;
    pass_count++;
    events.delete();
    for (int j = 0; j < k; j++) decided[dbase + j] = -1;
    if (first_decide) for (int t = 0; t < 2; t++) for (int i = 0; i < DSTATE_WORDS; i++) used[t][base_address + i] = 1'b0;
    if (decide) begin
      foreach (word_gained[i]) word_gained[i] = 1'b0;
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < words; i++) begin
          if (!used[t][base_address + i]) continue;
          dstate_reads[t]++;
          if (log_reads) read_log.push_back(t * 1024 + base_address + i);
          stn_esd_model::unpack_word(memory[t][base_address + i], states);
          for (int n = 0; n < 4; n++) begin
            stage = t * w + 2 * (4 * i + n);
            if (decision_stage(t, stage)) decided[dbase + stage] = states[n];
          end
        end
      end
    end

    // BRANCH INPUTS
    for (int j = 0; j < k; j++) begin
      if (sys[j] < -CH_MAX || sys[j] > CH_MAX || par[j] < -CH_MAX || par[j] > CH_MAX)
        $fatal(1, "stn_siso_r4_model: channel value out of range at stage %0d", j);
      if (!first_job && (apr[j] < -EXT_MAX || apr[j] > EXT_MAX))
        $fatal(1, "stn_siso_r4_model: a-priori value out of range at stage %0d", j);
      apriori = first_job ? 0 : apr[j];
      g_sys[j] = sat(sys[j] + apriori, SYS_APR_MAX);
      l_par[j] = par[j];
    end
    ext = new[k];
    hard = new[k];
    changed = new[k];
    flag = new[k];
    new_beta = new[2 * nw * 8];
    tail_vector(tail, tail_beta);
    for (int s = 0; s < 8; s++) tail_beta[s] = signed10(tail_beta[s]);

    // FORWARD
    for (int t = 0; t < 2; t++) begin
      for (int s = 0; s < 8; s++) begin
        if (t == 0) vec[s] = (s == 0) ? 0 : MET_FLOOR;
        else if (first_dec) vec[s] = 0;
        else vec[s] = alpha_store[(dec * 4 + 1) * 8 + s];
      end
      for (int step = t * w; step < (t + 1) * w; step += 2) begin
        for (int s = 0; s < 8; s++) alpha_all[step * 8 + s] = vec[s] & 1023;

        // possible states and decision
        if (decide) begin
          local_index = step - t * w;
          set = 8'hFF;
          if (decision_stage(t, step - 2) && decided[dbase + step - 2] >= 0)
            set &= fwd_set[2][decided[dbase + step - 2]];
          if (step == 2) set &= fwd_set[2][0];
          if (decision_stage(t, step + 2) && decided[dbase + step + 2] >= 0)
            set &= bwd_set[2][decided[dbase + step + 2]];
          possible_all[step] = set;
          if (decision_stage(t, step) && decided[dbase + step] < 0) begin
            choice = stn_esd_model::candidate(vec, thresh);
            if (choice >= 0 && set[choice]) begin
              if (keep_events)
                record_event(step, choice, vec, set,
                             '{decision_stage(t, step - 2) ? decided[dbase + step - 2] : -1, -1, -1,
                               decision_stage(t, step + 2) ? decided[dbase + step + 2] : -1},
                             apr[step], !first_job && flag_prev.size() != 0 && flag_prev[step],
                             !first_job && hard_prev[step], dbase);
              accepted_at[dbase + step] = pass_count;
              decided[dbase + step] = choice;
              decided_new++;
              word_gained[t * words + local_index / (2 * DSTATE_PER_WORD)] = 1'b1;
            end
          end
        end

        forward_step(step, vec, next_vec);
        step_norm[step] = max8_checked(next_vec);
        for (int s = 0; s < 8; s++) vec[s] = next_vec[s] - step_norm[step];
      end
      if (t == 0) new_alpha = vec;
    end

    // BACKWARD AND BIT LLRS
    for (int t = 0; t < 2; t++) begin
      for (int win = 0; win < nw; win++) begin
        first = t * w + WIN_LEN * win;
        last = t * w + ((WIN_LEN * win + WIN_LEN - 1 < w - 1) ? WIN_LEN * win + WIN_LEN - 1 : w - 1);
        for (int s = 0; s < 8; s++) begin
          if (win < nw - 1) vec[s] = first_dec ? 0 : beta_store[((dec * 2 + t) * nw + win + 1) * 8 + s];
          else if (t == 0) vec[s] = first_dec ? 0 : beta_store[((dec * 2 + 1) * nw) * 8 + s];
          else vec[s] = tail_beta[s];
        end
        for (int step = last - 1; step >= first; step -= 2) begin
          local_index = step - t * w;
          stage_vector(step, decide ? decided[dbase + step] : -1, decide ? possible_all[step] : 8'hFF, a_vec);
          odd_alpha(step, a_vec, next_vec);
          odd_beta(step + 1, vec, odd_vec);
          bit_llr(step + 1, next_vec, vec, first_job, first_job ? 1'b0 : hard_prev[step + 1],
                  ext[step + 1], hard[step + 1], changed[step + 1]);
          bit_llr(step, a_vec, odd_vec, first_job, first_job ? 1'b0 : hard_prev[step],
                  ext[step], hard[step], changed[step]);

          // decided pair bits
          own = '{-1, -1};
          if (decide && exchange && decision_stage(t, step) && decision_stage(t, step + 2)
              && decided[dbase + step] >= 0 && decided[dbase + step + 2] >= 0) begin
            own[0] = ((decided[dbase + step + 2] >> 1) ^ (decided[dbase + step] >> 1) ^ decided[dbase + step]) & 1;
            own[1] = ((decided[dbase + step + 2] >> 2) ^ (decided[dbase + step] >> 2)
                      ^ (decided[dbase + step] >> 1)) & 1;
          end
          for (int e = 0; e < 2; e++) output_word(step + e, own[e], first_job, hard_prev, flag_prev, apr,
                                                  ext, hard, changed, flag);

          backward_step(step, vec, next_vec);
          vec = next_vec;
        end
        for (int s = 0; s < 8; s++) new_beta[(t * nw + win) * 8 + s] = vec[s];
      end
    end

    // DECIDED-STATE WRITES
    if (decide) begin
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < words; i++) begin
          if (!word_gained[t * words + i]) continue;
          for (int n = 0; n < 4; n++) begin
            stage = t * w + 2 * (4 * i + n);
            states[n] = decision_stage(t, stage) ? decided[dbase + stage] : -1;
          end
          memory[t][base_address + i] = stn_esd_model::pack_word(states);
          used[t][base_address + i] = 1'b1;
          dstate_writes[t]++;
        end
      end
    end

    // STATISTICS
    for (int t = 0; t < 2; t++) begin
      metric_stages[t] = w / 2;
      if (!decide) continue;
      for (int step = t * w; step < (t + 1) * w; step += 2) if (decided[dbase + step] >= 0) metric_stages[t]--;
      last_decided[t] = decided[dbase + t * w + w - 2] >= 0;
      last_accepted[t] = last_decided[t] && accepted_at[dbase + t * w + w - 2] == pass_count;
    end
    if (decide) for (int j = 0; j < k; j++) if (decided[dbase + j] >= 0) decided_total++;

    // KEEP BOUNDARIES
    for (int s = 0; s < 8; s++) alpha_store[(dec * 4 + 1) * 8 + s] = new_alpha[s];
    for (int i = 0; i < 2 * nw * 8; i++) beta_store[dec * 2 * nw * 8 + i] = new_beta[i];
  endfunction

  // Output word of one stage by precedence
  protected function void output_word(int stage, int own, bit first_job, const ref bit hard_prev[],
      const ref bit flag_prev[], const ref int apr[], ref int ext[], ref bit hard[], ref bit changed[],
      ref bit flag[]);
    bit hard_read;
    bit flagged;
    hard_read = first_job ? 1'b0 : hard_prev[stage];
    flagged = !first_job && flag_prev.size() != 0 && flag_prev[stage];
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
    end else begin
      flag[stage] = 1'b0;
    end
    changed[stage] = first_job ? 1'b1 : (hard[stage] != hard_read);
  endfunction
endclass
