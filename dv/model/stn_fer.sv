module stn_fer;
  import stn_pkg::*;
  import stn_model_pkg::*;

  int std_perm[32] = '{0, 16, 8, 24, 4, 20, 12, 28, 2, 18, 10, 26, 6, 22, 14, 30,
                       1, 17, 9, 25, 5, 21, 13, 29, 3, 19, 11, 27, 7, 23, 15, 31};

  initial begin
    int            k;
    int            frames;
    int            iterations;
    int            max_log;
    int            scale;
    int            crc_stop;
    int            sign;
    int            points;
    int            seed;
    int            esd;
    int            esd_thresh;
    int            esd_start;
    int            list_errors;
    int            no_exchange;
    int            windows;
    int            radix;
    int            engines;
    real           start;
    real           step;
    real           es_n0_db;
    desc_t         d;
    bit            c[];
    int            d0[];
    int            d1[];
    int            d2[];
    bit            e_bits[];
    byte           llr[];
    byte           sent[];
    byte           no_soft_buffer[];
    byte           soft_buffer[];
    bit            hard[];
    stop_reason_e  stop;
    crc_result_e   crc;
    int            used;
    byte           decoded[];
    stn_decode_trace trace;
    int            errors;
    int            half_iters;
    longint        metric_reads;
    longint        metric_writes;
    longint        decided_reads;
    longint        decided_writes;
    longint        boundary;
    string         failed;

    // SETTINGS
    if (!$value$plusargs("FER_K=%d", k)) k = 6144;
    if (!$value$plusargs("FER_FRAMES=%d", frames)) frames = 100;
    if (!$value$plusargs("FER_ITER=%d", iterations)) iterations = 6;
    if (!$value$plusargs("FER_MAX_LOG=%d", max_log)) max_log = 0;
    if (!$value$plusargs("FER_SCALE=%d", scale)) scale = 11;
    if (!$value$plusargs("FER_CRC_STOP=%d", crc_stop)) crc_stop = 0;
    if (!$value$plusargs("FER_SIGN=%d", sign)) sign = 0;
    if (!$value$plusargs("FER_START=%f", start)) start = -4.6;
    if (!$value$plusargs("FER_STEP=%f", step)) step = 0.1;
    if (!$value$plusargs("FER_POINTS=%d", points)) points = 8;
    if (!$value$plusargs("FER_SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("FER_ESD=%d", esd)) esd = 0;
    if (!$value$plusargs("FER_ESD_THRESH=%d", esd_thresh)) esd_thresh = 40;
    if (!$value$plusargs("FER_ESD_START=%d", esd_start)) esd_start = 1;
    if (!$value$plusargs("FER_LIST_ERRORS=%d", list_errors)) list_errors = 0;
    if (!$value$plusargs("FER_ESD_NO_EXCHANGE=%d", no_exchange)) no_exchange = 0;
    if (!$value$plusargs("FER_RADIX=%d", radix)) radix = 2;
    if (radix != 2 && radix != 4) $fatal(1, "stn_fer: radix %0d", radix);
    stn_turbo_model::no_exchange = (no_exchange != 0);
    engines = (radix == 4) ? 2 : 4;
    windows = (k / engines + WIN_LEN - 1) / WIN_LEN;

    // rate 1/3 over the whole circular buffer, CRC24A
    d = '0;
    d.job_type = JOB_DECODE;
    d.k = K_W'(k);
    d.f1 = QPP_F_W'(stn_qpp_table::f1_for(k));
    d.f2 = QPP_F_W'(stn_qpp_table::f2_for(k));
    d.ncb = CB_W'(stn_rm_model::kw(k));
    d.e = CB_W'(stn_rm_model::max_e(k, 0, stn_rm_model::kw(k)));
    d.mode = (max_log != 0) ? MODE_MAX_LOG : MODE_LOG_MAP;
    d.ext_scale = SCALE_W'(scale);
    d.iter_limit = ITER_W'(iterations);
    d.crc_stop = (crc_stop != 0);
    d.sign_count = SIGN_W'(sign);
    d.crc_len = 24;
    d.crc_poly = 24'h864CFB;
    d.esd_en = (esd != 0);
    d.esd_threshold = ESD_THRESH_W'(esd_thresh);
    d.esd_start = ITER_W'(esd_start);
    if (stn_param_check::check(d) != STATUS_OK) $fatal(1, "stn_fer: %s", stn_param_check::violation(d));

    $display("es_n0_db frames errors mean_iterations metric_rd metric_wr decided_rd decided_wr boundary");
    for (int p = 0; p < points; p++) begin
      es_n0_db = start + p * step;
      errors = 0;
      half_iters = 0;
      metric_reads = 0;
      metric_writes = 0;
      decided_reads = 0;
      decided_writes = 0;
      boundary = 0;
      failed = "";
      for (int frame = 0; frame < frames; frame++) begin
        stn_channel::make_block(k, 0, 24, 'h864CFB, c);
        stn_channel::encode(k, 0, int'(d.f1), int'(d.f2), c, d0, d1, d2);
        stn_channel::rate_match(k, 0, int'(d.e), int'(d.ncb), 0, std_perm, d0, d1, d2, e_bits);
        stn_channel::channel(e_bits, es_n0_db, seed * 1000003 + p * 65537 + frame, llr);

        // the decode of stn_job_model::run, with its trace kept for the access counts
        stn_rm_model::recover(k, 0, int'(d.e), int'(d.ncb), 0, std_perm, llr, no_soft_buffer,
                              d0, d1, d2, soft_buffer);
        trace = new();
        stn_turbo_model::decode(d, d0, d1, d2, hard, stop, crc, used, trace, radix == 4);
        stn_turbo_model::pack(k, 0, hard, decoded);
        stn_turbo_model::pack(k, 0, c, sent);
        foreach (sent[i]) begin
          if (decoded[i] != sent[i]) begin
            errors++;
            failed = $sformatf("%s %0d", failed, frame);
            break;
          end
        end
        half_iters += used;

        // FORWARD-METRIC, DECIDED-STATE AND BOUNDARY ACCESSES
        // An alpha vector that is kept costs one write and one read of the array.
        foreach (trace.half[i]) begin
          boundary += longint'(engines * (windows - 1));
          if (trace.half[i].h >= 3) boundary += longint'(engines * (windows - 1));
          for (int t = 0; t < 4; t++) begin
            metric_writes += longint'(trace.half[i].metric_stages[t]);
            metric_reads += longint'(trace.half[i].metric_stages[t]);
            decided_reads += longint'(trace.half[i].dstate_reads[t]);
            decided_writes += longint'(trace.half[i].dstate_writes[t]);
          end
        end
      end
      $display("%.2f %0d %0d %.3f %0d %0d %0d %0d %0d", es_n0_db, frames, errors, half_iters / (2.0 * frames),
               metric_reads, metric_writes, decided_reads, decided_writes, boundary);
      if (list_errors != 0) $display("frame_errors %.2f%s", es_n0_db, failed);
      $fflush();
    end
    $finish;
  end
endmodule
