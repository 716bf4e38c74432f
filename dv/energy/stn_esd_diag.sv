// Replays one frame of the frame error program and finds its first wrong early state decision.
module stn_esd_diag;
  import stn_pkg::*;
  import stn_model_pkg::*;

  int std_perm[32] = '{0, 16, 8, 24, 4, 20, 12, 28, 2, 18, 10, 26, 6, 22, 14, 30,
                       1, 17, 9, 25, 5, 21, 13, 29, 3, 19, 11, 27, 7, 23, 15, 31};

  // Bits in error among decoder stages lo to hi of a natural-order decision array
  function automatic int wrong_near(input bit hard[], input int order[], input bit sent[], int lo, int hi);
    int count = 0;
    for (int j = lo; j <= hi; j++) begin
      if (j < 0 || j >= order.size()) continue;
      if (hard[order[j]] != sent[order[j]]) count++;
    end
    return count;
  endfunction

  function automatic int changed_near(input bit a[], input bit b[], input int order[], int lo, int hi);
    int count = 0;
    for (int j = lo; j <= hi; j++) begin
      if (j < 0 || j >= order.size()) continue;
      if (a[order[j]] != b[order[j]]) count++;
    end
    return count;
  endfunction

  function automatic int errors_of(input bit hard[], input bit sent[]);
    int count = 0;
    foreach (sent[i]) if (hard[i] != sent[i]) count++;
    return count;
  endfunction

  initial begin
    int              k;
    int              w;
    int              seed;
    int              frame;
    int              iterations;
    int              crc_stop;
    int              sign;
    int              thresh;
    int              start;
    int              window_check;
    real             es_n0_db;
    desc_t           d;
    bit              c[];
    int              d0[];
    int              d1[];
    int              d2[];
    bit              e_bits[];
    byte             llr[];
    byte             no_soft_buffer[];
    byte             soft_buffer[];
    int              order[2][];  // natural position of each decoder stage
    int              path[2][];  // encoder state of each decoder stage
    bit              hard[];
    stop_reason_e    stop;
    crc_result_e     crc;
    int              used[3];
    int              errors[3];
    stn_decode_trace trace[3];
    stn_esd_event    first_event;
    int              first_half;
    int              first_local;
    int              wrong_states;
    int              wrong_flags;
    int              flagged_near;
    int              state;
    int              a;

    if (!$value$plusargs("DIAG_K=%d", k)) k = 6144;
    if (!$value$plusargs("DIAG_SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("DIAG_FRAME=%d", frame)) frame = 0;
    if (!$value$plusargs("DIAG_ES_N0=%f", es_n0_db)) es_n0_db = -4.0;
    if (!$value$plusargs("DIAG_ITER=%d", iterations)) iterations = 6;
    if (!$value$plusargs("DIAG_CRC_STOP=%d", crc_stop)) crc_stop = 0;
    if (!$value$plusargs("DIAG_SIGN=%d", sign)) sign = 0;
    if (!$value$plusargs("DIAG_THRESH=%d", thresh)) thresh = 50;
    if (!$value$plusargs("DIAG_START=%d", start)) start = 4;
    w = k / 4;

    d = '0;
    d.job_type = JOB_DECODE;
    d.k = K_W'(k);
    d.f1 = QPP_F_W'(stn_qpp_table::f1_for(k));
    d.f2 = QPP_F_W'(stn_qpp_table::f2_for(k));
    d.ncb = CB_W'(stn_rm_model::kw(k));
    d.e = CB_W'(stn_rm_model::max_e(k, 0, stn_rm_model::kw(k)));
    d.mode = MODE_LOG_MAP;
    d.ext_scale = SCALE_W'(11);
    d.iter_limit = ITER_W'(iterations);
    d.crc_stop = (crc_stop != 0);
    d.sign_count = SIGN_W'(sign);
    d.crc_len = 24;
    d.crc_poly = 24'h864CFB;
    d.esd_threshold = ESD_THRESH_W'(thresh);
    d.esd_start = ITER_W'(start);

    // the frame as the frame error program makes it, one point per run
    for (int f = 0; f <= frame; f++) stn_channel::make_block(k, 0, 24, 'h864CFB, c);
    stn_channel::encode(k, 0, int'(d.f1), int'(d.f2), c, d0, d1, d2);
    stn_channel::rate_match(k, 0, int'(d.e), int'(d.ncb), 0, std_perm, d0, d1, d2, e_bits);
    stn_channel::channel(e_bits, es_n0_db, seed * 1000003 + frame, llr);
    stn_rm_model::recover(k, 0, int'(d.e), int'(d.ncb), 0, std_perm, llr, no_soft_buffer, d0, d1, d2, soft_buffer);

    // ENCODER PATHS
    for (int dec = 0; dec < 2; dec++) begin
      order[dec] = new[k];
      path[dec] = new[k];
      state = 0;
      for (int j = 0; j < k; j++) begin
        order[dec][j] = (dec == 0) ? j : stn_qpp_table::pi(k, int'(d.f1), int'(d.f2), j);
        path[dec][j] = state;
        a = int'(c[order[dec][j]]) ^ ((state >> 1) & 1) ^ (state & 1);
        state = 4 * a + (state >> 1);
      end
    end

    // OFF, ON, ON WITHOUT THE EXCHANGE
    for (int run = 0; run < 3; run++) begin
      d.esd_en = (run != 0);
      stn_turbo_model::no_exchange = (run == 2);
      trace[run] = new();
      trace[run].detail = 1'b1;
      stn_turbo_model::decode(d, d0, d1, d2, hard, stop, crc, used[run], trace[run]);
      errors[run] = errors_of(hard, c);
    end
    $display("DIAG seed=%0d frame=%0d es_n0=%.2f errors_off=%0d errors_on=%0d errors_no_exchange=%0d half_off=%0d half_on=%0d half_no_exchange=%0d",
             seed, frame, es_n0_db, errors[0], errors[1], errors[2], used[0], used[1], used[2]);

    // FIRST WRONG DECISION
    // Engines run in lockstep, so within a half-iteration the earliest local index comes first.
    first_event = null;
    first_half = 0;
    first_local = w;
    wrong_states = 0;
    foreach (trace[1].half[i]) begin
      foreach (trace[1].half[i].events[n]) begin
        automatic stn_esd_event e = trace[1].half[i].events[n];
        automatic int dec = trace[1].half[i].dec;
        if (e.state == path[dec][e.stage]) continue;
        wrong_states++;
        if (first_event == null || (first_half == i + 1 && e.stage % w < first_local)) begin
          first_event = e;
          first_half = i + 1;
          first_local = e.stage % w;
        end
      end
    end
    // most confident wrong decision, the margin a threshold must pass to keep it out
    begin
      automatic int lowest = 0;
      automatic int right_below[4] = '{0, 0, 0, 0};
      automatic int wrong_below[4] = '{0, 0, 0, 0};
      automatic int bands[4] = '{-60, -70, -80, -100};
      foreach (trace[1].half[i]) begin
        foreach (trace[1].half[i].events[n]) begin
          automatic stn_esd_event e = trace[1].half[i].events[n];
          automatic bit wrong = e.state != path[trace[1].half[i].dec][e.stage];
          if (wrong && e.margin < lowest) lowest = e.margin;
          for (int b = 0; b < 4; b++) begin
            if (e.margin < bands[b] && wrong) wrong_below[b]++;
            if (e.margin < bands[b] && !wrong) right_below[b]++;
          end
        end
      end
      $display("DIAG lowest_wrong_margin=%0d wrong_below_60_70_80_100=%0d,%0d,%0d,%0d right_below_60_70_80_100=%0d,%0d,%0d,%0d",
               lowest, wrong_below[0], wrong_below[1], wrong_below[2], wrong_below[3],
               right_below[0], right_below[1], right_below[2], right_below[3]);
    end
    wrong_flags = 0;
    foreach (c[i]) if (trace[1].x_flag[i] && trace[1].half[$].hard[i] != c[i]) wrong_flags++;
    $display("DIAG wrong_states=%0d wrong_flags_at_end=%0d", wrong_states, wrong_flags);
    if (first_event == null) $display("DIAG first none");
    else begin
      automatic int h = first_half;
      automatic int dec = (h % 2 == 1) ? 0 : 1;
      automatic int kk = first_event.stage;
      automatic int t = kk / w;
      automatic int j = kk % w;
      automatic bit sent_bits[];
      automatic string neighbours;
      sent_bits = c;
      neighbours = "";
      for (int n = 0; n < 4; n++) begin
        automatic int offset = (n < 2) ? n - 2 : n - 1;
        automatic int state_n = first_event.neighbour[n];
        if (state_n < 0) neighbours = {neighbours, $sformatf(" k%s%0d:-", (offset > 0) ? "+" : "", offset)};
        else neighbours = {neighbours, $sformatf(" k%s%0d:%0d%s%s", (offset > 0) ? "+" : "", offset, state_n,
                                                 (state_n == path[dec][kk + offset]) ? "" : "!",
                                                 (n < 2 && first_event.this_pass[n]) ? "p" : "")};
      end
      flagged_near = 0;
      for (int m = kk - 4; m <= kk + 1; m++) if (m >= 0 && m < k && h >= 2 && trace[1].half[h-2].flag[order[dec][m]]) flagged_near++;
      $display("DIAG first h=%0d dec=%0d engine=%0d local=%0d window=%0d in_window=%0d state=%0d true=%0d margin=%0d set=%02h neighbours=%s",
               h, dec + 1, t, j, j / WIN_LEN, j % WIN_LEN, first_event.state, path[dec][kk], first_event.margin,
               first_event.possible, neighbours);
      $display("DIAG input apriori=%0d flagged=%0d hard_read=%0d sent=%0d flagged_inputs_k-4..k+1=%0d",
               first_event.apriori, first_event.flagged, first_event.hard_read, c[order[dec][kk]], flagged_near);
      // a-priori and systematic values of the inputs k - 3 to k - 1 that point away from the sent bit
      begin
        automatic int wrong_apriori = 0;
        automatic int largest = 0;
        automatic int wrong_sys = 0;
        automatic int wrong_hard = 0;
        for (int m = kk - 3; m < kk; m++) begin
          automatic int position = order[dec][m];
          automatic int value = (h >= 2) ? trace[1].half[h-2].ext[position] : 0;
          automatic int sign = c[position] ? -1 : 1;
          if (value * sign < 0) begin
            wrong_apriori++;
            if (-value * sign > largest) largest = -value * sign;
          end
          if (d0[position] * sign < 0) wrong_sys++;
          if (h >= 2 && trace[1].half[h-2].hard[position] != c[position]) wrong_hard++;
        end
        $display("DIAG inputs k-3..k-1 wrong_apriori=%0d largest_wrong_apriori=%0d wrong_sys=%0d wrong_hard_read=%0d",
                 wrong_apriori, largest, wrong_sys, wrong_hard);
      end
      // hard decisions of the stages k - 8 to k + 8 of this decoder before and after the pass
      $display("DIAG near k-8..k+8: wrong_on_before=%0d wrong_off_before=%0d wrong_off_after=%0d wrong_off_end=%0d changed_on_last_two=%0d changed_on_h-1=%0d changed_on_h-2=%0d",
               (h >= 2) ? wrong_near(trace[1].half[h-2].hard, order[dec], sent_bits, j - 8 + t * w, j + 8 + t * w) : -1,
               (h >= 2) ? wrong_near(trace[0].half[h-2].hard, order[dec], sent_bits, j - 8 + t * w, j + 8 + t * w) : -1,
               (h <= trace[0].half.size()) ? wrong_near(trace[0].half[h-1].hard, order[dec], sent_bits, j - 8 + t * w, j + 8 + t * w) : -1,
               wrong_near(trace[0].half[$].hard, order[dec], sent_bits, j - 8 + t * w, j + 8 + t * w),
               (h >= 3) ? changed_near(trace[1].half[h-2].hard, trace[1].half[h-3].hard, order[dec], j - 8 + t * w, j + 8 + t * w) : -1,
               (h >= 2) ? trace[1].half[h-2].changed_count : -1,
               (h >= 3) ? trace[1].half[h-3].changed_count : -1);
      // inputs of the stages before the decision, a-priori as read in half-iteration h
      for (int m = kk - 6; m <= kk + 1; m++) begin
        automatic int position;
        if (m < 0 || m >= k) continue;
        position = order[dec][m];
        $display("DIAG stage %0d%s sent=%0d state=%0d sys=%0d par=%0d apriori=%0d flag=%0d hard_in=%0d apriori_off=%0d hard_off_in=%0d",
                 m - t * w, (m == kk) ? "*" : "", c[position], path[dec][m], d0[position],
                 (dec == 0) ? d1[m] : d2[m], (h >= 2) ? trace[1].half[h-2].ext[position] : 0,
                 (h >= 2) ? trace[1].half[h-2].flag[position] : 0, (h >= 2) ? trace[1].half[h-2].hard[position] : 0,
                 (h >= 2) ? trace[0].half[h-2].ext[position] : 0, (h >= 2) ? trace[0].half[h-2].hard[position] : 0);
      end

      // bits in error of the whole block over the half-iterations, with and without decisions
      for (int i = 0; i < trace[1].half.size() || i < trace[0].half.size(); i++) begin
        $display("DIAG half %0d errors_off=%0d errors_on=%0d decided_new=%0d flagged=%0d",
                 i + 1, (i < trace[0].half.size()) ? errors_of(trace[0].half[i].hard, c) : -1,
                 (i < trace[1].half.size()) ? errors_of(trace[1].half[i].hard, c) : -1,
                 (i < trace[1].half.size()) ? trace[1].half[i].decided_new : -1,
                 (i < trace[1].half.size()) ? trace[1].half[i].flagged_words : -1);
      end
    end
    $finish;
  end
endmodule
