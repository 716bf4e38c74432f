// EXPECTED RESULTS
// Results come from the model's job API. The counters are also predicted here from the
// access-counter rules and the decisions in the model's trace, and the encoder output from
// the model's encoder and rate matcher, as a check of the model.
class stn_tb_expect;
  // WALKS
  // Walks of the load, ceil(E / N)
  static function int walks(desc_t d, input int perm[32]);
    int k = int'(d.k);
    int n;
    if (!stn_qpp_table::has_k(k) || d.f >= d.k || int'(d.ncb) < stn_rm_model::kpi(k)
        || int'(d.ncb) > stn_rm_model::kw(k) || !stn_param_check::perm_valid(perm)) begin
      return 1;
    end
    n = stn_tb_jobgen::non_null(k, int'(d.f), int'(d.ncb), perm);
    return n == 0 ? 1 : (int'(d.e) + n - 1) / n;
  endfunction

  // DECODE JOBS
  // The model's job result, with its trace. A HARQ job passes the SB_IN bytes as memory
  // holds them, and the model saturates them.
  static function void decode(stn_tb_job j);
    byte none[];
    j.walks = walks(j.d, j.perm);
    if (j.d.harq) j.exp = stn_job_model::run(j.d, j.perm, j.llr, j.sb_old);
    else j.exp = stn_job_model::run(j.d, j.perm, j.llr, none);
    j.trace = j.exp.trace;
    predict_access(j);
    if (j.exp.status != STATUS_OK) return;

    // The model's counters against the rules, then the model's counters are expected
    for (int m = 0; m < ACC_COUNTERS; m++) begin
      acc_counter_e counter = acc_counter_e'(m);
      if (counter != ACC_DROPPED && longint'(j.exp.access[m]) != j.acc_exp[m]) begin
        stn_tb_report::fail(j.num, {"model ", counter.name(), " against the access rules"},
                            $sformatf("%0d", j.acc_exp[m]), $sformatf("%0d", j.exp.access[m]));
      end
      if (counter != ACC_DROPPED) j.acc_exp[m] = longint'(j.exp.access[m]);
    end
    if (longint'(j.exp.dropped_max) != j.dropped_max) begin
      stn_tb_report::fail(j.num, "model DROPPED bound against the access rules",
                          $sformatf("%0d", j.dropped_max), $sformatf("%0d", j.exp.dropped_max));
    end
    j.dropped_max = longint'(j.exp.dropped_max);
  endfunction

  // ACCESS COUNTERS
  // From the access-counter rules of the interface note, with the decided stages and the
  // decided-state words of each half-iteration taken from the trace
  static function void predict_access(stn_tb_job j);
    int k = int'(j.d.k);
    int w = k / 4;
    int nw = (w + 31) / 32;
    int u = (w + 3) / 4;
    int f = int'(j.d.f);
    int hard_words = (4 - f / w) * nw - (f % w) / 32;
    bit sweep = j.d.crc_len != 0;
    int start = j.d.esd_en ? int'(j.d.esd_start) : 0;
    foreach (j.acc_exp[m]) j.acc_exp[m] = 0;
    j.dropped_max = 0;
    if (j.is_encode() || j.exp.status != STATUS_OK) return;

    j.acc_exp[ACC_LLR_WR] = longint'(3 * k) * j.walks;
    for (int h = 1; h <= j.exp.half_iters; h++) begin
      int decided = 0;
      int words_read = 0;
      int words_written = 0;
      if (j.trace != null && h <= j.trace.half.size()) begin
        stn_half_record r = j.trace.half[h-1];
        decided = r.decided_total;
        foreach (r.dstate_reads[t]) begin
          words_read += r.dstate_reads[t];
          words_written += r.dstate_writes[t];
        end
      end
      j.acc_exp[ACC_LLR_RD] += h % 2 == 1 ? k : 2 * k;
      j.acc_exp[ACC_EXTR_RD] += h == 1 ? 0 : k;
      j.acc_exp[ACC_EXTR_WR] += k;
      j.acc_exp[ACC_METRIC_RD] += k - decided;
      j.acc_exp[ACC_METRIC_WR] += k - decided;
      j.acc_exp[ACC_DECIDED_RD] += words_read;
      j.acc_exp[ACC_DECIDED_WR] += words_written;
      j.acc_exp[ACC_BOUNDARY] += 4 * (nw - 1) * (h >= 3 ? 2 : 1);
      j.acc_exp[ACC_HARD] += k + (sweep ? hard_words : 0);
      check_dstate_rule(j, h, start, u, words_read, words_written);
    end
    j.acc_exp[ACC_HARD] += hard_words;

    // A whole half-iteration after H, no decisions, every decided-state word read and written. None
    // is started after the limit or after a half-iteration that the sign rule ends.
    if (j.exp.stop == STOP_CRC && j.exp.half_iters < 2 * int'(j.d.iter_limit)
        && !sign_rule_holds(j)) begin
      int h = j.exp.half_iters + 1;
      j.dropped_max = (h % 2 == 1 ? k : 2 * k) + 5 * k + 4 * (nw - 1) * (h >= 3 ? 2 : 1);
      if (start != 0 && h >= 2 * start + 1) j.dropped_max += 4 * u;
      if (start != 0 && h >= 2 * start - 1) j.dropped_max += 4 * u;
    end
  endfunction

  // The sign-stability rule at the last half-iteration, from the changed counts
  static function bit sign_rule_holds(stn_tb_job j);
    int stable = 0;
    int last = j.exp.half_iters;
    if (j.trace == null || j.d.sign_count == 0 || last % 2 != 0) return 1'b0;
    for (int i = 2; i <= last; i += 2) begin
      if (j.trace.half[i-2].changed_count == 0 && j.trace.half[i-1].changed_count == 0) stable++;
      else stable = 0;
    end
    return stable >= int'(j.d.sign_count);
  endfunction

  // The trace's decided-state words against the rule of the interface note. Words are read
  // once they hold a decision, so a decoder's reads grow by at most the words it wrote.
  static function void check_dstate_rule(stn_tb_job j, int h, int start, int u, int words_read,
                                         int words_written);
    int read_low = 0;
    int read_high = 0;
    if (j.trace == null) return;
    if (start != 0 && h >= 2 * start + 1) begin
      stn_half_record previous = j.trace.half[h-3];
      int read_before = 0;
      int written_before = 0;
      foreach (previous.dstate_reads[t]) begin
        read_before += previous.dstate_reads[t];
        written_before += previous.dstate_writes[t];
      end
      read_low = read_before;
      read_high = read_before + written_before;
      if (h <= 2 * start + 2) read_low = written_before;
      if (read_high > 4 * u) read_high = 4 * u;
    end
    if (words_read < read_low || words_read > read_high) begin
      stn_tb_report::fail(j.num, $sformatf("model decided-state reads of half-iteration %0d", h),
                          $sformatf("%0d to %0d", read_low, read_high), $sformatf("%0d", words_read));
    end
    if (words_written > ((start != 0 && h >= 2 * start - 1) ? 4 * u : 0)) begin
      stn_tb_report::fail(j.num, $sformatf("model decided-state writes of half-iteration %0d", h),
                          $sformatf("at most %0d", (start != 0 && h >= 2 * start - 1) ? 4 * u : 0),
                          $sformatf("%0d", words_written));
    end
  endfunction

  // ENCODE JOBS
  // Dispatch checks of an encode job, from the interface note
  static function status_e encode_status(desc_t d, input int perm[32]);
    int k = int'(d.k);
    if (!stn_qpp_table::has_k(k) || d.f >= d.k || d.f1 < 1 || int'(d.f1) > k - 1
        || int'(d.f2) > k - 1 || d.e == 0 || d.llr_addr[2:0] != 0 || d.out_addr[2:0] != 0
        || !stn_param_check::perm_valid(perm)) begin
      return STATUS_PARAM;
    end
    if (int'(d.ncb) < stn_rm_model::kpi(k) || int'(d.ncb) > stn_rm_model::kw(k)) return STATUS_PARAM;
    if (!stn_qpp_table::is_permutation(k, int'(d.f1), int'(d.f2))) return STATUS_QPP;
    return STATUS_OK;
  endfunction

  // The model's encode result. The dispatch checks and the output bytes are also made
  // here from the interface note and the first N rate-matched bits, and must agree.
  static function void encode(stn_tb_job j);
    bit      e_bits[];
    status_e status = encode_status(j.d, j.perm);
    j.exp = stn_job_model::run_encode(j.d, j.perm, j.llr);
    j.enc_bytes = new[0];
    j.walks = 0;
    foreach (j.acc_exp[m]) j.acc_exp[m] = 0;
    j.dropped_max = 0;
    if (j.exp.status != status) begin
      stn_tb_report::fail(j.num, "model encode status against the dispatch checks", status.name(),
                          j.exp.status.name());
    end
    if (j.exp.status != STATUS_OK) return;
    j.walks = walks(j.d, j.perm);
    stn_tb_jobgen::transmitted_bits(j, e_bits);
    j.enc_bytes = new[(e_bits.size() + 7) / 8];
    foreach (j.enc_bytes[i]) j.enc_bytes[i] = 8'h00;
    foreach (e_bits[n]) if (e_bits[n]) j.enc_bytes[n/8] = j.enc_bytes[n/8] | byte'(1 << (n % 8));
    if (j.exp.encoded.size() != j.enc_bytes.size()) begin
      stn_tb_report::fail(j.num, "model encoded length", $sformatf("%0d", j.enc_bytes.size()),
                          $sformatf("%0d", j.exp.encoded.size()));
      return;
    end
    foreach (j.enc_bytes[i]) begin
      if (j.exp.encoded[i] != j.enc_bytes[i]) begin
        stn_tb_report::fail(j.num, $sformatf("model encoded byte %0d against the rate matcher", i),
                            $sformatf("0x%02h", j.enc_bytes[i]), $sformatf("0x%02h",
                            j.exp.encoded[i]));
        break;
      end
    end
    j.enc_bytes = j.exp.encoded;
  endfunction

  static function stn_job_result encode_error(stn_tb_job j, status_e status);
    stn_job_result result = new();
    result.status = j.exp.status == STATUS_OK ? status : j.exp.status;
    return result;
  endfunction

  // DECISION CONFLICTS
  // Bits that both decoders decided, and how many of them they decided differently
  static function void conflicts(stn_tb_job j, output int both, output int differ);
    int k = int'(j.d.k);
    int w = k / 4;
    int bit1[];
    int bit2[];
    both = 0;
    differ = 0;
    if (j.trace == null || j.trace.decided[0].size() != k) return;
    bit1 = new[k];
    bit2 = new[k];
    foreach (bit1[i]) begin
      bit1[i] = -1;
      bit2[i] = -1;
    end
    for (int s = 0; s < k - 1; s++) begin
      if (s % w == w - 1) continue;
      if (j.trace.decided[0][s] >= 0 && j.trace.decided[0][s+1] >= 0) begin
        bit1[s] = stn_esd_model::decided_bit(j.trace.decided[0][s], j.trace.decided[0][s+1]);
      end
      if (j.trace.decided[1][s] >= 0 && j.trace.decided[1][s+1] >= 0) begin
        bit2[stn_qpp_table::pi(k, int'(j.d.f1), int'(j.d.f2), s)] =
            stn_esd_model::decided_bit(j.trace.decided[1][s], j.trace.decided[1][s+1]);
      end
    end
    foreach (bit1[i]) begin
      if (bit1[i] >= 0 && bit2[i] >= 0) begin
        both++;
        if (bit1[i] != bit2[i]) differ++;
      end
    end
  endfunction

  // HARQ SATURATION
  // Sums beyond +31 (high) and below -31 (low) in the walks of a combining job, counted
  // where the walk has wrapped past Ncb - 1. Follows the walk order of the decoder note.
  static function void saturation(stn_tb_job j, output int high, output int low);
    int stream[];
    int index[];
    int value[];
    int ncb = int'(j.d.ncb);
    int e = int'(j.d.e);
    int start;
    int taken = 0;
    high = 0;
    low = 0;
    if (!j.d.harq || j.sb_old.size() < ncb) return;
    stn_rm_model::cb_map(int'(j.d.k), int'(j.d.f), j.perm, stream, index);
    start = stn_rm_model::k0(int'(j.d.k), ncb, int'(j.d.rv));
    value = new[ncb];
    for (int q = 0; q < ncb; q++) value[q] = stn_rm_model::sat(int'(j.sb_old[q]), CH_MAX);
    for (int walk = 0; walk < j.walks && taken < e; walk++) begin
      for (int step = 0; step < ncb && taken < e; step++) begin
        int q = (start + step) % ncb;
        int sum;
        if (stream[q] < 0) continue;
        sum = value[q] + stn_rm_model::sat(int'(j.llr[taken]), CH_MAX);
        taken++;
        if (walk > 0 || start + step >= ncb) begin
          if (sum > CH_MAX) high++;
          if (sum < -CH_MAX) low++;
        end
        value[q] = stn_rm_model::sat(sum, CH_MAX);
      end
    end
  endfunction

  // DECISIONS AT EDGES
  // Both sides of a window edge (local stages 31 and 32) decided in one segment
  static function bit decided_at_window_edge(stn_tb_job j);
    int w = int'(j.d.k) / 4;
    if (j.trace == null || w <= 32) return 1'b0;
    for (int dec = 0; dec < 2; dec++) begin
      if (j.trace.decided[dec].size() != int'(j.d.k)) continue;
      for (int t = 0; t < 4; t++) begin
        for (int edge_stage = 32; edge_stage < w; edge_stage += 32) begin
          if (j.trace.decided[dec][t*w+edge_stage-1] >= 0 && j.trace.decided[dec][t*w+edge_stage] >= 0)
            return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // The last stage of a segment and stage 2 of the next, the nearest that may be decided
  static function bit decided_at_segment_edge(stn_tb_job j);
    int w = int'(j.d.k) / 4;
    if (j.trace == null) return 1'b0;
    for (int dec = 0; dec < 2; dec++) begin
      if (j.trace.decided[dec].size() != int'(j.d.k)) continue;
      for (int t = 1; t < 4; t++) begin
        if (j.trace.decided[dec][t*w-1] >= 0 && j.trace.decided[dec][t*w+2] >= 0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Stages decided by both decoders at the end of the job
  static function int decided_stages(stn_tb_job j);
    int count = 0;
    if (j.trace == null) return 0;
    for (int i = 0; i < 2; i++) foreach (j.trace.decided[i][s]) if (j.trace.decided[i][s] >= 0) count++;
    return count;
  endfunction
endclass
