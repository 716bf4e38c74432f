module stn_iter_study;
  import stn_pkg::*;
  import stn_model_pkg::*;

  // Constituent decoder whose first half-iteration per decoder takes its
  // segment and window boundaries from a training pass instead of the
  // equiprobable vector.
  class stn_trained_siso extends stn_siso_model;
    int train_len;

    function new(int k, int train_len);
      super.new(k, 1'b0, 16);
      this.train_len = train_len;
    endfunction

    static function int max8(input int v[8]);
      return max_mod(max_mod(max_mod(v[0], v[1]), max_mod(v[2], v[3])),
                     max_mod(max_mod(v[4], v[5]), max_mod(v[6], v[7])));
    endfunction

    // beta at stage first, trained from the equiprobable vector at stage last + 1
    function void train_backward(int first, int last, output int beta[8]);
      int next_vec[8];
      int top;
      beta = '{default: 0};
      for (int stage = last; stage >= first; stage--) begin
        for (int s = 0; s < 8; s++) begin
          next_vec[s] = maxs_mod(beta[next_state[s][0]] + gamma(stage, s, 0),
                                 beta[next_state[s][1]] + gamma(stage, s, 1));
        end
        top = max8(next_vec);
        for (int s = 0; s < 8; s++) beta[s] = (next_vec[s] - top) & 1023;
      end
    endfunction

    // alpha at stage last + 1, trained from the equiprobable vector at stage first
    function void train_forward(int first, int last, output int alpha[8]);
      int c[8];
      int s0;
      int top;
      alpha = '{default: 0};
      for (int stage = first; stage <= last; stage++) begin
        for (int sn = 0; sn < 8; sn++) begin
          s0 = 2 * (sn & 3);
          c[sn] = maxs_mod(alpha[s0] + gamma(stage, s0, input_into[sn][0]),
                           alpha[s0 + 1] + gamma(stage, s0 + 1, input_into[sn][1]));
        end
        top = max8(c);
        for (int s = 0; s < 8; s++) alpha[s] = (c[s] - top) & 1023;
      end
    endfunction

    function void run(int dec, bit first_job, bit first_dec,
        input int sys[], input int par[], input int apr[], input bit hard_prev[], input int tail[6],
        output int ext[], output bit hard[], output bit changed[]);
      int vec[8];
      int first;
      int last;
      if (first_dec && train_len > 0) begin
        for (int j = 0; j < k; j++) begin
          g_sys[j] = sat(sys[j] + (first_job ? 0 : apr[j]), SYS_APR_MAX);
          l_par[j] = par[j];
        end

        // TRAIN SEGMENT ALPHA
        for (int t = 1; t < 4; t++) begin
          first = t * w - ((train_len < w) ? train_len : w);
          train_forward(first, t * w - 1, vec);
          for (int s = 0; s < 8; s++) alpha_store[(dec * 4 + t) * 8 + s] = vec[s];
        end

        // TRAIN WINDOW BETA
        for (int t = 0; t < 4; t++) begin
          for (int win = 0; win < nw; win++) begin
            if (t == 0 && win == 0) continue;
            first = t * w + WIN_LEN * win;
            last = first + train_len - 1;
            if (last > (t + 1) * w - 1) last = (t + 1) * w - 1;
            train_backward(first, last, vec);
            for (int s = 0; s < 8; s++) beta_store[((dec * 4 + t) * nw + win) * 8 + s] = vec[s];
          end
        end
        first_dec = 1'b0;
      end
      half_iteration(dec, first_job, first_dec, sys, par, apr, hard_prev, tail, ext, hard, changed);
    endfunction
  endclass

  // CRC24A syndrome of a one at each position, for flipped-bit checks
  function automatic void syndromes(int k, int len, int unsigned poly, output int unsigned syn[]);
    int unsigned mask;
    int unsigned r;
    mask = (32'd1 << len) - 1;
    syn = new[k];
    r = poly & mask;
    for (int p = k - 1; p >= 0; p--) begin
      syn[p] = r;
      r = r[len-1] ? (((r << 1) & mask) ^ (poly & mask)) : ((r << 1) & mask);
    end
  endfunction

  int std_perm[32] = '{0, 16, 8, 24, 4, 20, 12, 28, 2, 18, 10, 26, 6, 22, 14, 30,
                       1, 17, 9, 25, 5, 21, 13, 29, 3, 19, 11, 27, 7, 23, 15, 31};

  initial begin
    int               k;
    int               frames;
    int               limit;
    int               seed;
    int               train_len;
    int               flips;
    int               check;
    real              es_n0_db;
    desc_t            d;
    bit               c[];
    int               d0[];
    int               d1[];
    int               d2[];
    bit               e_bits[];
    byte              llr[];
    byte              first_transmission[];
    byte              soft_buffer[];
    int unsigned      syn[];
    stn_trained_siso  siso;
    stn_job_result    expected;
    int               interleaver[];
    int               x_ext[];
    bit               x_hard[];
    int               sys[];
    int               par[];
    int               apr[];
    bit               hard_prev[];
    int               tail[2][6];
    int               ext[];
    bit               decision[];
    bit               changed[];
    int               reliability[];
    int               weakest[$];
    int               position;
    int unsigned      remainder;
    bit               pass;
    int               h;
    int               errors;
    int               undetected;
    int               half_total;
    int               flip_stops;
    int               mismatches;
    byte              sent[];
    byte              decoded[];

    // SETTINGS
    if (!$value$plusargs("STUDY_K=%d", k)) k = 6144;
    if (!$value$plusargs("STUDY_FRAMES=%d", frames)) frames = 100;
    if (!$value$plusargs("STUDY_ITER=%d", limit)) limit = 8;
    if (!$value$plusargs("STUDY_ES_N0=%f", es_n0_db)) es_n0_db = -4.26;
    if (!$value$plusargs("STUDY_SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("STUDY_TRAIN=%d", train_len)) train_len = 0;
    if (!$value$plusargs("STUDY_FLIPS=%d", flips)) flips = 0;
    if (!$value$plusargs("STUDY_CHECK=%d", check)) check = 0;

    d = '0;
    d.job_type = JOB_DECODE;
    d.k = K_W'(k);
    d.f1 = QPP_F_W'(stn_qpp_table::f1_for(k));
    d.f2 = QPP_F_W'(stn_qpp_table::f2_for(k));
    d.ncb = CB_W'(stn_rm_model::kw(k));
    d.e = CB_W'(stn_rm_model::max_e(k, 0, stn_rm_model::kw(k)));
    d.mode = MODE_LOG_MAP;
    d.ext_scale = 16;
    d.iter_limit = ITER_W'(limit);
    d.crc_stop = 1'b1;
    d.crc_len = 24;
    d.crc_poly = 24'h864CFB;
    if (stn_param_check::check(d) != STATUS_OK) $fatal(1, "stn_iter_study: %s", stn_param_check::violation(d));

    interleaver = new[k];
    for (int j = 0; j < k; j++) interleaver[j] = stn_qpp_table::pi(k, int'(d.f1), int'(d.f2), j);
    syndromes(k, 24, 'h864CFB, syn);
    errors = 0;
    undetected = 0;
    half_total = 0;
    flip_stops = 0;
    mismatches = 0;

    for (int frame = 0; frame < frames; frame++) begin
      stn_channel::make_block(k, 0, 24, 'h864CFB, c);
      stn_channel::encode(k, 0, int'(d.f1), int'(d.f2), c, d0, d1, d2);
      stn_channel::rate_match(k, 0, int'(d.e), int'(d.ncb), 0, std_perm, d0, d1, d2, e_bits);
      stn_channel::channel(e_bits, es_n0_db, seed * 1000003 + frame, llr);
      stn_rm_model::recover(k, 0, int'(d.e), int'(d.ncb), 0, std_perm, llr, first_transmission,
                            d0, d1, d2, soft_buffer);

      // DECODE LOOP
      siso = new(k, train_len);
      x_ext = new[k];
      x_hard = new[k];
      sys = new[k];
      par = new[k];
      apr = new[k];
      hard_prev = new[k];
      reliability = new[k];
      for (int i = 0; i < 2; i++) begin
        tail[i][0] = d0[k + 2 * i];
        tail[i][1] = d1[k + 2 * i];
        tail[i][2] = d2[k + 2 * i];
        tail[i][3] = d0[k + 2 * i + 1];
        tail[i][4] = d1[k + 2 * i + 1];
        tail[i][5] = d2[k + 2 * i + 1];
      end
      h = 0;
      pass = 1'b0;
      while (!pass && h < 2 * limit) begin
        h++;
        for (int j = 0; j < k; j++) begin
          position = (h % 2 == 1) ? j : interleaver[j];
          sys[j] = d0[position];
          par[j] = (h % 2 == 1) ? d1[j] : d2[j];
          apr[j] = x_ext[position];
          hard_prev[j] = x_hard[position];
        end
        siso.run((h % 2 == 1) ? 0 : 1, h == 1, h <= 2, sys, par, apr, hard_prev,
                 tail[(h % 2 == 1) ? 0 : 1], ext, decision, changed);
        for (int j = 0; j < k; j++) begin
          position = (h % 2 == 1) ? j : interleaver[j];
          reliability[position] = sys[j] + ((h == 1) ? 0 : apr[j]) + ext[j];
          if (reliability[position] < 0) reliability[position] = -reliability[position];
          x_ext[position] = ext[j];
          x_hard[position] = decision[j];
        end
        remainder = stn_crc::remainder(24, 'h864CFB, x_hard, 0);
        pass = (remainder == 0);

        // FLIPPED-BIT CHECKS
        if (!pass && flips > 0) begin
          weakest = {};
          for (int j = 0; j < k; j++) begin
            if (weakest.size() < flips || reliability[j] < reliability[weakest[$]]) begin
              position = 0;
              while (position < weakest.size() && reliability[weakest[position]] <= reliability[j]) position++;
              weakest.insert(position, j);
              if (weakest.size() > flips) void'(weakest.pop_back());
            end
          end
          foreach (weakest[a]) begin
            if (!pass && remainder == syn[weakest[a]]) begin
              x_hard[weakest[a]] = !x_hard[weakest[a]];
              pass = 1'b1;
            end
            for (int b = a + 1; b < weakest.size() && !pass; b++) begin
              if (remainder == (syn[weakest[a]] ^ syn[weakest[b]])) begin
                x_hard[weakest[a]] = !x_hard[weakest[a]];
                x_hard[weakest[b]] = !x_hard[weakest[b]];
                pass = 1'b1;
              end
            end
          end
          if (pass) flip_stops++;
        end
      end

      stn_turbo_model::pack(k, 0, x_hard, decoded);
      stn_turbo_model::pack(k, 0, c, sent);
      foreach (sent[i]) begin
        if (decoded[i] != sent[i]) begin
          errors++;
          if (pass) undetected++;
          break;
        end
      end
      half_total += h;

      // the plain loop must agree with the reference model
      if (check != 0 && train_len == 0 && flips == 0) begin
        expected = stn_job_model::run(d, std_perm, llr);
        if (expected.half_iters != h) mismatches++;
        else foreach (decoded[i]) if (decoded[i] != expected.decoded[i]) begin
          mismatches++;
          break;
        end
      end
    end
    $display("es_n0_db frames errors mean_iterations undetected flip_stops train flips mismatches");
    $display("%.2f %0d %0d %.3f %0d %0d %0d %0d %0d", es_n0_db, frames, errors, half_total / (2.0 * frames),
             undetected, flip_stops, train_len, flips, mismatches);
    if (mismatches != 0) $fatal(1, "stn_iter_study: %0d frames differ from the reference model", mismatches);
    $finish;
  end
endmodule
