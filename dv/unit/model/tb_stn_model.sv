module tb_stn_model;
  import stn_pkg::*;
  import stn_model_pkg::*;

  localparam real NOISELESS = 1000.0;  // Es/N0 that selects +/-31 LLRs without noise
  localparam int CRC24A = 'h864CFB;

  int std_perm[32] = '{0, 16, 8, 24, 4, 20, 12, 28, 2, 18, 10, 26, 6, 22, 14, 30,
                       1, 17, 9, 25, 5, 21, 13, 29, 3, 19, 11, 27, 7, 23, 15, 31};
  int tests_passed = 0;
  int tests_failed = 0;
  int errors = 0;

  // BOOKKEEPING
  function automatic void expect_true(bit ok, string what);
    if (!ok) begin
      if (errors < 10) $display("  mismatch: %s", what);
      errors++;
    end
  endfunction

  function automatic void close_test(string name);
    if (errors == 0) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
    errors = 0;
  endfunction

  // JOB HELPERS
  function automatic desc_t make_desc(int k, int f, int e, int ncb, int rv, bit max_log, int scale,
      int iter, bit crc_stop, int sign, int crc_len, int crc_poly);
    desc_t d;
    d = '0;
    d.job_type = JOB_DECODE;
    d.k = K_W'(k);
    d.f = K_W'(f);
    d.f1 = QPP_F_W'(stn_qpp_table::f1_for(k));
    d.f2 = QPP_F_W'(stn_qpp_table::f2_for(k));
    d.e = CB_W'(e);
    d.ncb = CB_W'(ncb);
    d.rv = 2'(rv);
    d.mode = max_log ? MODE_MAX_LOG : MODE_LOG_MAP;
    d.ext_scale = SCALE_W'(scale);
    d.iter_limit = ITER_W'(iter);
    d.crc_stop = crc_stop;
    d.sign_count = SIGN_W'(sign);
    d.crc_len = CRC_LEN_W'(crc_len);
    d.crc_poly = CRC_MAX'(crc_poly);
    d.llr_addr = 32'h0001_0000;
    d.sb_in_addr = 32'h0002_0000;
    d.sb_out_addr = 32'h0003_0000;
    d.out_addr = 32'h0004_0000;
    d.tag = 32'hC0DE_0000 + k;
    return d;
  endfunction

  // Rate 1/3 over the whole circular buffer. Log-MAP jobs carry a scale other
  // than 16 so that a scale leaking into that mode shows.
  function automatic desc_t full_rate_desc(int k, bit max_log, int iter, bit crc_stop, int sign);
    return make_desc(k, 0, stn_rm_model::max_e(k, 0, stn_rm_model::kw(k)), stn_rm_model::kw(k), 0,
                     max_log, max_log ? 11 : 7, iter, crc_stop, sign, 24, CRC24A);
  endfunction

  function automatic void transmit(desc_t d, real es_n0_db, int unsigned seed, output bit c[], output byte llr[]);
    int  d0[];
    int  d1[];
    int  d2[];
    bit  e_bits[];
    stn_channel::make_block(int'(d.k), int'(d.f), int'(d.crc_len), int'(d.crc_poly), c);
    stn_channel::encode(int'(d.k), int'(d.f), int'(d.f1), int'(d.f2), c, d0, d1, d2);
    stn_channel::rate_match(int'(d.k), int'(d.f), int'(d.e), int'(d.ncb), int'(d.rv), std_perm, d0, d1, d2, e_bits);
    if (es_n0_db >= NOISELESS) begin
      llr = new[e_bits.size()];
      foreach (e_bits[i]) llr[i] = e_bits[i] ? -8'sd31 : 8'sd31;
    end else begin
      stn_channel::channel(e_bits, es_n0_db, seed, llr);
    end
  endfunction

  function automatic bit same_bytes(input byte a[], input byte b[]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic stn_job_result decode_block(desc_t d, real es_n0_db, int unsigned seed, output byte sent[]);
    bit  c[];
    byte llr[];
    transmit(d, es_n0_db, seed, c, llr);
    stn_turbo_model::pack(int'(d.k), int'(d.f), c, sent);
    return stn_job_model::run(d, std_perm, llr);
  endfunction

  // CRC
  function automatic void test_crc_catalogue();
    string message;
    bit    bits[];
    message = "123456789";
    bits = new[8 * message.len()];
    for (int i = 0; i < message.len(); i++)
      for (int b = 0; b < 8; b++) bits[8 * i + b] = message[i][7-b];
    expect_true(stn_crc::remainder(8, 'h07, bits, 0) == 'hF4, "CRC-8/SMBUS check value");
    expect_true(stn_crc::remainder(12, 'h80F, bits, 0) == 'hF5B, "CRC-12/DECT check value");
    expect_true(stn_crc::remainder(16, 'h1021, bits, 0) == 'h31C3, "CRC-16/XMODEM check value");
    expect_true(stn_crc::remainder(8, 'h107, bits, 0) == 'hF4, "bits above L ignored");
    expect_true(stn_crc::passes(0, 'h123, bits, 0), "L = 0 always passes");
    close_test("crc_catalogue");
  endfunction

  function automatic void test_crc_block();
    bit c[];
    int position;
    int kinds[3][4] = '{'{6144, 0, 24, CRC24A}, '{1056, 32, 16, 'h1021}, '{40, 8, 24, 'h800063}};
    foreach (kinds[i]) begin
      stn_channel::make_block(kinds[i][0], kinds[i][1], kinds[i][2], kinds[i][3], c);
      expect_true(c.size() == kinds[i][0], "block length");
      for (int n = 0; n < kinds[i][1]; n++) expect_true(c[n] == 0, "filler bit is zero");
      expect_true(stn_crc::passes(kinds[i][2], kinds[i][3], c, kinds[i][1]), "block passes its CRC");
      for (int trial = 0; trial < 64; trial++) begin
        position = $urandom_range(kinds[i][0] - 1, kinds[i][1]);
        c[position] = !c[position];
        expect_true(!stn_crc::passes(kinds[i][2], kinds[i][3], c, kinds[i][1]), "single error detected");
        c[position] = !c[position];
      end
    end
    close_test("crc_block");
  endfunction

  // QPP
  function automatic bit permutes(int k, int f1, int f2);
    bit seen[];
    int p;
    seen = new[k];
    for (int i = 0; i < k; i++) begin
      p = stn_qpp_table::pi(k, f1, f2, i);
      if (seen[p]) return 1'b0;
      seen[p] = 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic void test_qpp_table();
    int k;
    expect_true(stn_qpp_table::count() == 188, "188 block sizes");
    expect_true(stn_qpp_table::k_at(0) == 40 && stn_qpp_table::f1_for(40) == 3 && stn_qpp_table::f2_for(40) == 10, "first entry");
    expect_true(stn_qpp_table::f1_for(6144) == 263 && stn_qpp_table::f2_for(6144) == 480, "last entry");
    for (int i = 0; i < stn_qpp_table::count(); i++) begin
      k = stn_qpp_table::k_at(i);
      expect_true(k_is_valid(K_W'(k)), $sformatf("K %0d in the package table", k));
      expect_true(stn_qpp_table::is_permutation(k, stn_qpp_table::f1_for(k), stn_qpp_table::f2_for(k)),
                  $sformatf("table pair of K %0d passes the rule", k));
      expect_true(permutes(k, stn_qpp_table::f1_for(k), stn_qpp_table::f2_for(k)), $sformatf("table pair of K %0d permutes", k));
    end
    expect_true(!stn_qpp_table::has_k(41) && !stn_qpp_table::has_k(520) && !stn_qpp_table::has_k(6208), "K outside the table");
    close_test("qpp_table");
  endfunction

  function automatic void test_qpp_rule();
    int sizes[5] = '{40, 48, 72, 120, 168};
    int k;
    int f1;
    int f2;
    expect_true(!stn_qpp_table::is_permutation(40, 3, 2) && !permutes(40, 3, 2), "K 40 with (3, 2)");
    foreach (sizes[i]) begin
      for (f1 = 1; f1 < sizes[i]; f1++)
        for (f2 = 0; f2 < sizes[i]; f2++)
          expect_true(stn_qpp_table::is_permutation(sizes[i], f1, f2) == permutes(sizes[i], f1, f2),
                      $sformatf("rule against search at K %0d (%0d, %0d)", sizes[i], f1, f2));
    end
    for (int trial = 0; trial < 400; trial++) begin
      k = stn_qpp_table::k_at($urandom_range(187, 0));
      f1 = $urandom_range(k - 1, 1);
      f2 = (trial % 2 == 0) ? 2 * $urandom_range((k - 1) / 2, 0) : $urandom_range(k - 1, 0);
      expect_true(stn_qpp_table::is_permutation(k, f1, f2) == permutes(k, f1, f2),
                  $sformatf("rule against search at K %0d (%0d, %0d)", k, f1, f2));
    end
    close_test("qpp_rule");
  endfunction

  // PARAMETER CHECKS AND ERROR RESULTS
  function automatic void expect_status(desc_t d, status_e status, string what);
    expect_true(stn_param_check::check(d) == status,
                $sformatf("%s: %s, expected %s (%s)", what, stn_param_check::check(d).name(), status.name(),
                          stn_param_check::violation(d)));
  endfunction

  function automatic void test_param_checks();
    desc_t base;
    desc_t d;
    int    kw;
    int    kpi;
    base = make_desc(40, 0, stn_rm_model::max_e(40, 0, 192), 192, 0, 1'b0, 16, 4, 1'b1, 0, 24, CRC24A);
    kw = stn_rm_model::kw(40);
    kpi = stn_rm_model::kpi(40);
    expect_true(kw == 192 && kpi == 64 && stn_rm_model::nd(40) == 20, "K 40 geometry");
    expect_status(base, STATUS_OK, "valid job");

    d = base; d.job_type = JOB_ENCODE;              expect_status(d, STATUS_PARAM, "encode job");
    d = base; d.harq = 1'b1;                        expect_status(d, STATUS_OK, "HARQ");
    d.sb_in_addr = d.sb_in_addr + 4;                expect_status(d, STATUS_PARAM, "soft-buffer input address used");
    d = base; d.esd_en = 1'b1;                      expect_status(d, STATUS_PARAM, "ESD from iteration 0");
    d = base; d.esd_en = 1'b1; d.esd_start = 5;     expect_status(d, STATUS_OK, "ESD starting beyond the limit");
    d = base; d.k = 44;                             expect_status(d, STATUS_PARAM, "K 44");
    d = base; d.k = 6208;                           expect_status(d, STATUS_PARAM, "K 6208");
    d = base; d.f = 40;                             expect_status(d, STATUS_PARAM, "F = K");
    d = base; d.f1 = 0;                             expect_status(d, STATUS_PARAM, "f1 0");
    d = base; d.f1 = 41;                            expect_status(d, STATUS_PARAM, "f1 41");
    d = base; d.f2 = 40;                            expect_status(d, STATUS_PARAM, "f2 K");
    d = base; d.iter_limit = 0;                     expect_status(d, STATUS_PARAM, "iterations 0");
    d = base; d.iter_limit = 9;                     expect_status(d, STATUS_PARAM, "iterations 9");
    d = base; d.iter_limit = 8;                     expect_status(d, STATUS_OK, "iterations 8");
    d = base; d.crc_len = 25;                       expect_status(d, STATUS_PARAM, "CRC length 25");
    d = base; d.crc_len = 0;                        expect_status(d, STATUS_OK, "CRC length 0");
    d = base; d.ext_scale = 0;                      expect_status(d, STATUS_PARAM, "scale 0");
    d = base; d.ext_scale = 17;                     expect_status(d, STATUS_PARAM, "scale 17");
    d = base; d.ncb = CB_W'(kpi - 1);               expect_status(d, STATUS_PARAM, "Ncb below KPI");
    d = base; d.ncb = CB_W'(kw + 1);                expect_status(d, STATUS_PARAM, "Ncb above KW");
    d = base; d.ncb = CB_W'(kpi); d.e = 1;          expect_status(d, STATUS_OK, "Ncb = KPI");
    d = base; d.e = 0;                              expect_status(d, STATUS_PARAM, "E 0");
    d = base; d.e = d.e + 1;                        expect_status(d, STATUS_PARAM, "E above the bound");
    d.sb_write = 1'b1;                              expect_status(d, STATUS_OK, "E above the bound with SB_WRITE");
    d.e = 32767;                                    expect_status(d, STATUS_OK, "E 32767 with SB_WRITE");
    d = base; d.f = 8;                              expect_status(d, STATUS_PARAM, "filler lowers the bound");
    d = base; d.f = 8; d.e = d.e - 16;              expect_status(d, STATUS_OK, "filler with E at the bound");
    d = base; d.llr_addr = d.llr_addr + 4;          expect_status(d, STATUS_PARAM, "LLR address");
    d = base; d.out_addr = d.out_addr + 1;          expect_status(d, STATUS_PARAM, "output address");
    d = base; d.sb_out_addr = d.sb_out_addr + 2;    expect_status(d, STATUS_OK, "soft-buffer address unused");
    d.sb_write = 1'b1;                              expect_status(d, STATUS_PARAM, "soft-buffer address used");
    d = base; d.sb_in_addr = d.sb_in_addr + 3;      expect_status(d, STATUS_OK, "soft-buffer input address unused");
    d = base; d.f1 = 3; d.f2 = 2;                   expect_status(d, STATUS_QPP, "(3, 2) at K 40");
    d = base; d.f1 = 2;                             expect_status(d, STATUS_QPP, "even f1");
    d = base; d.f1 = 5;                             expect_status(d, STATUS_QPP, "f1 shares 5 with K");
    d = base; d.f2 = 4;                             expect_status(d, STATUS_QPP, "f2 lacks 5");
    d = base; d.f1 = 3; d.f2 = 2; d.iter_limit = 0; expect_status(d, STATUS_PARAM, "parameter error first");
    d = make_desc(6144, 0, 18444, 18528, 3, 1'b1, 1, 8, 1'b0, 15, 24, CRC24A);
    expect_status(d, STATUS_OK, "K 6144 rate 1/3");
    d.f2 = 482;                                     expect_status(d, STATUS_QPP, "f2 of K 6144 lacks 3");
    close_test("param_checks");
  endfunction

  function automatic void test_error_results();
    desc_t         base;
    desc_t         d;
    stn_job_result r;
    base = make_desc(40, 0, 132, 192, 0, 1'b0, 16, 4, 1'b1, 0, 24, CRC24A);

    d = base; d.iter_limit = 0; d.sb_write = 1'b1;
    r = stn_job_model::run(d, std_perm, '{});
    expect_true(r.status == STATUS_PARAM && r.sb_invalid && r.halt && r.decoded.size() == 0 &&
                r.stop == STOP_NONE && r.crc == CRC_NOT_CHECKED && r.half_iters == 0, "parameter error with SB_WRITE");
    d.sb_write = 1'b0;
    r = stn_job_model::run(d, std_perm, '{});
    expect_true(r.status == STATUS_PARAM && !r.sb_invalid && !r.halt, "parameter error without SB_WRITE");
    d = base; d.f1 = 3; d.f2 = 2; d.sb_write = 1'b1;
    r = stn_job_model::run(d, std_perm, '{});
    expect_true(r.status == STATUS_QPP && r.sb_invalid && r.halt, "QPP error with SB_WRITE");

    d = base; d.sb_write = 1'b1;
    r = stn_job_model::axi_error(d, STREAM_LLR_RD);
    expect_true(r.status == STATUS_AXI_LLR_RD && r.sb_invalid && r.halt && r.decoded.size() == 0, "LLR read error");
    r = stn_job_model::axi_error(d, STREAM_SB_WR);
    expect_true(r.status == STATUS_AXI_SB_WR && r.sb_invalid && r.halt, "soft-buffer write error");
    r = stn_job_model::axi_error(d, STREAM_DEC_WR);
    expect_true(r.status == STATUS_AXI_DEC_WR && !r.sb_invalid && !r.halt && r.half_iters == 0, "decoded-bit write error");
    expect_true(stn_job_model::axi_error(d, STREAM_SB_RD) == null, "soft-buffer read unused");
    expect_true(stn_job_model::axi_error(d, STREAM_ENC_RD) == null, "encoder read unused");
    d.sb_write = 1'b0;
    r = stn_job_model::axi_error(d, STREAM_LLR_RD);
    expect_true(r.status == STATUS_AXI_LLR_RD && !r.sb_invalid && !r.halt, "LLR read error without SB_WRITE");
    expect_true(stn_job_model::axi_error(d, STREAM_SB_WR) == null, "soft-buffer write unused");
    d.iter_limit = 0;
    r = stn_job_model::axi_error(d, STREAM_LLR_RD);
    expect_true(r.status == STATUS_PARAM, "error on a job that fails at dispatch");
    close_test("error_results");
  endfunction

  // RATE MATCHING AND RECOVERY
  // Sub-block interleaver written as the matrix of TS 36.212 Section 5.1.4.1.1
  function automatic void test_interleaver_matrix();
    int  sizes[4] = '{40, 6144, 1056, 2048};
    int  fillers[4] = '{0, 0, 32, 1000};
    int  perm[32];
    int  k;
    int  f;
    int  r;
    int  nulls;
    int  y[3][];
    int  v[3][];
    int  stream[];
    int  index[];
    int  expected;
    int  count;
    int  columns[$];
    foreach (sizes[i]) begin
      k = sizes[i];
      f = fillers[i];
      perm = std_perm;
      if (i == 3) begin
        for (int c = 0; c < 32; c++) columns.push_back(c);
        columns.shuffle();
        foreach (perm[c]) perm[c] = columns[c];
      end
      r = (k + 4 + 31) / 32;
      nulls = 32 * r - (k + 4);
      for (int s = 0; s < 3; s++) begin
        // row-wise fill, nulls first, -1 marks a null, 4 * n + s a value
        y[s] = new[32 * r];
        for (int n = 0; n < 32 * r; n++)
          y[s][n] = (n < nulls || (s < 2 && n - nulls < f)) ? -1 : 4 * (n - nulls) + s;
        v[s] = new[32 * r];
      end
      for (int col = 0; col < 32; col++) begin
        for (int row = 0; row < r; row++) begin
          v[0][col * r + row] = y[0][32 * row + perm[col]];
          v[1][col * r + row] = y[1][32 * row + perm[col]];
        end
      end
      for (int m = 0; m < 32 * r; m++) v[2][m] = y[2][(perm[m / r] + 32 * (m % r) + 1) % (32 * r)];
      stn_rm_model::cb_map(k, f, perm, stream, index);
      count = 0;
      for (int q = 0; q < 96 * r; q++) begin
        if (q < 32 * r) expected = v[0][q];
        else if ((q - 32 * r) % 2 == 0) expected = v[1][(q - 32 * r) / 2];
        else expected = v[2][(q - 32 * r) / 2];
        if (expected < 0) count++;
        expect_true(expected < 0 ? stream[q] == -1 : (stream[q] == expected % 4 && index[q] == expected / 4),
                    $sformatf("K %0d position %0d", k, q));
      end
      expect_true(count == 3 * nulls + 2 * f, $sformatf("K %0d null count", k));
    end
    expect_true(stn_rm_model::k0(6144, 18528, 0) == 386 && stn_rm_model::k0(6144, 18528, 1) == 5018 &&
                stn_rm_model::k0(6144, 18528, 2) == 9650 && stn_rm_model::k0(6144, 18528, 3) == 14282,
                "k0 of K 6144 at full Ncb");
    expect_true(stn_rm_model::k0(40, 100, 1) == 2 * (2 * 7 + 2), "k0 of K 40 at Ncb 100");
    close_test("interleaver_matrix");
  endfunction

  function automatic void round_trip(int k, int f, int ncb, int e, int rv);
    bit  c[];
    int  d0[];
    int  d1[];
    int  d2[];
    int  r0[];
    int  r1[];
    int  r2[];
    int  sent;
    int  got;
    int  received;
    bit  e_bits[];
    byte llr[];
    byte none[];
    byte sb[];
    string where;
    where = $sformatf("K %0d F %0d Ncb %0d E %0d rv %0d", k, f, ncb, e, rv);
    stn_channel::make_block(k, f, 0, 0, c);
    stn_channel::encode(k, f, stn_qpp_table::f1_for(k), stn_qpp_table::f2_for(k), c, d0, d1, d2);
    stn_channel::rate_match(k, f, e, ncb, rv, std_perm, d0, d1, d2, e_bits);
    llr = new[e];
    foreach (e_bits[i]) llr[i] = e_bits[i] ? -8'sd31 : 8'sd31;
    stn_rm_model::recover(k, f, e, ncb, rv, std_perm, llr, none, r0, r1, r2, sb);
    expect_true(sb.size() == ncb, {where, ": soft-buffer size"});
    received = 0;
    for (int n = 0; n < k + 4; n++) begin
      for (int s = 0; s < 3; s++) begin
        sent = (s == 0) ? d0[n] : (s == 1) ? d1[n] : d2[n];
        got = (s == 0) ? r0[n] : (s == 1) ? r1[n] : r2[n];
        if (sent == NULL_BIT) begin
          expect_true(got == ((s == 0) ? 31 : 0), $sformatf("%s: filler d%0d[%0d] is %0d", where, s, n, got));
        end else begin
          expect_true(got == 0 || got == ((sent != 0) ? -31 : 31), $sformatf("%s: d%0d[%0d] is %0d", where, s, n, got));
          if (got != 0) received++;
          if (ncb == stn_rm_model::kw(k) && e == stn_rm_model::max_e(k, f, ncb))
            expect_true(got != 0, $sformatf("%s: d%0d[%0d] not received", where, s, n));
        end
      end
    end
    expect_true(received == e, $sformatf("%s: %0d values received", where, received));
    foreach (sb[q]) expect_true(sb[q] == 0 || sb[q] == 31 || sb[q] == -31, {where, ": soft-buffer value"});
  endfunction

  function automatic void test_round_trip();
    int k;
    int f;
    int kw;
    int rate_half;
    for (int rv = 0; rv < 4; rv++) begin
      for (int i = 0; i < 3; i++) begin
        k = (i == 0) ? 40 : (i == 1) ? 6144 : 1056;
        f = (i == 0) ? 0 : (i == 1) ? 0 : 24;
        kw = stn_rm_model::kw(k);
        round_trip(k, f, kw, stn_rm_model::max_e(k, f, kw), rv);
        round_trip(k, 8, kw, stn_rm_model::max_e(k, 8, kw) - 5, rv);
        rate_half = (k * 2) / 3 + stn_rm_model::kpi(k);
        round_trip(k, f, rate_half, stn_rm_model::max_e(k, f, rate_half), rv);
        round_trip(k, f, stn_rm_model::kpi(k), k / 3, rv);
      end
    end
    close_test("round_trip");
  endfunction

  function automatic void test_combining();
    byte llr[];
    byte old[];
    byte sb[];
    int  d0[];
    int  d1[];
    int  d2[];
    byte none[];
    llr = new[132];
    foreach (llr[i]) llr[i] = (i % 3 == 0) ? -8'sd128 : (i % 3 == 1) ? 8'sd20 : 8'sd100;
    stn_rm_model::recover(40, 0, 132, 192, 0, std_perm, llr, none, d0, d1, d2, old);
    foreach (old[q]) expect_true(old[q] == 0 || old[q] == -31 || old[q] == 20 || old[q] == 31, "input saturation");
    foreach (llr[i]) llr[i] = -8'sd15;
    stn_rm_model::recover(40, 0, 132, 192, 0, std_perm, llr, old, d0, d1, d2, sb);
    foreach (old[q]) begin
      if (old[q] != 0) expect_true(sb[q] == ((old[q] == -31) ? -31 : old[q] - 15), "combined value");
      else expect_true(sb[q] == 0, "null stays zero");
    end
    close_test("combining");
  endfunction

  // ENCODER
  // Both constituent encoders re-run on the trellis of the decoder note
  function automatic void test_termination();
    int sizes[3] = '{40, 1056, 6144};
    bit c[];
    int d0[];
    int d1[];
    int d2[];
    int k;
    int state;
    int u;
    int a;
    int tail_x[3];
    int tail_z[3];
    foreach (sizes[i]) begin
      k = sizes[i];
      stn_channel::make_block(k, 0, 24, CRC24A, c);
      stn_channel::encode(k, 0, stn_qpp_table::f1_for(k), stn_qpp_table::f2_for(k), c, d0, d1, d2);
      for (int dec = 0; dec < 2; dec++) begin
        state = 0;
        for (int j = 0; j < k; j++) begin
          u = (dec == 0) ? int'(c[j]) : int'(c[stn_qpp_table::pi(k, stn_qpp_table::f1_for(k), stn_qpp_table::f2_for(k), j)]);
          a = u ^ ((state >> 1) & 1) ^ (state & 1);
          expect_true(((a ^ (state >> 2) ^ state) & 1) == ((dec == 0) ? d1[j] : d2[j]),
                      $sformatf("K %0d decoder %0d parity %0d", k, dec + 1, j));
          expect_true(dec == 1 || d0[j] == u, "systematic bit");
          state = 4 * a + (state >> 1);
        end
        tail_x = '{d0[k + 2 * dec], d2[k + 2 * dec], d1[k + 2 * dec + 1]};
        tail_z = '{d1[k + 2 * dec], d0[k + 2 * dec + 1], d2[k + 2 * dec + 1]};
        for (int i = 0; i < 3; i++) begin
          a = tail_x[i] ^ ((state >> 1) & 1) ^ (state & 1);
          expect_true(a == 0, $sformatf("K %0d decoder %0d tail %0d drives zero", k, dec + 1, i));
          expect_true(((a ^ (state >> 2) ^ state) & 1) == tail_z[i], $sformatf("K %0d tail parity %0d", k, i));
          state = 4 * a + (state >> 1);
        end
        expect_true(state == 0, $sformatf("K %0d decoder %0d ends in state %0d", k, dec + 1, state));
      end
    end
    close_test("termination");
  endfunction

  // SISO AGAINST A FULL-BLOCK BCJR
  function automatic int ref_maxs(bit max_log, int x, int y);
    int m;
    int d;
    m = (x >= y) ? x : y;
    d = (x >= y) ? x - y : y - x;
    if (max_log) return m;
    return m + ((d == 0) ? 3 : (d <= 3) ? 2 : (d <= 8) ? 1 : 0);
  endfunction

  function automatic int ref_max8(bit max_log, input int v[8]);
    return ref_maxs(max_log, ref_maxs(max_log, ref_maxs(max_log, v[0], v[1]), ref_maxs(max_log, v[2], v[3])),
                    ref_maxs(max_log, ref_maxs(max_log, v[4], v[5]), ref_maxs(max_log, v[6], v[7])));
  endfunction

  // Unwindowed recursions in plain integers from alpha_0 and beta_K
  function automatic void reference_siso(int k, bit max_log, int scale, input int sys[], input int par[],
      input int apr[], input int tail[6], output int ext[], output bit hard[]);
    int alpha[];
    int beta[];
    int g[];
    int nxt[8][2];
    int par_bit[8][2];
    int cand[8];
    int lambda[2][8];
    int top;
    int le;
    int best;
    int state;
    int total[8];
    for (int s = 0; s < 8; s++) begin
      for (int u = 0; u < 2; u++) begin
        nxt[s][u] = 4 * (u ^ ((s >> 1) & 1) ^ (s & 1)) + (s >> 1);
        par_bit[s][u] = (u ^ ((s >> 1) & 1) ^ (s & 1)) ^ (s >> 2) ^ (s & 1);
      end
    end
    alpha = new[(k + 1) * 8];
    beta = new[(k + 1) * 8];
    g = new[k];
    ext = new[k];
    hard = new[k];
    for (int j = 0; j < k; j++) g[j] = (sys[j] + apr[j] > 88) ? 88 : (sys[j] + apr[j] < -88) ? -88 : sys[j] + apr[j];

    // forward, every state from its two predecessors
    for (int s = 0; s < 8; s++) alpha[s] = (s == 0) ? 0 : -128;
    for (int j = 0; j < k; j++) begin
      for (int s = 0; s < 8; s++) cand[s] = -100000;
      for (int sn = 0; sn < 8; sn++) begin
        for (int r3 = 0; r3 < 2; r3++) begin
          for (int u = 0; u < 2; u++) begin
            state = 2 * (sn & 3) + r3;
            if (nxt[state][u] != sn) continue;
            top = alpha[j * 8 + state] + ((u == 0) ? g[j] : 0) + ((par_bit[state][u] == 0) ? par[j] : 0);
            cand[sn] = (r3 == 0) ? top : ref_maxs(max_log, cand[sn], top);
          end
        end
      end
      for (int s = 0; s < 8; s++) alpha[(j + 1) * 8 + s] = cand[s];
    end

    // termination
    for (int s = 0; s < 8; s++) begin
      total[s] = 0;
      state = s;
      for (int i = 0; i < 3; i++) begin
        if ((((state >> 1) ^ state) & 1) == 0) total[s] += tail[2 * i];
        if ((((state >> 2) ^ state) & 1) == 0) total[s] += tail[2 * i + 1];
        state = state >> 1;
      end
    end
    best = total[0];
    for (int s = 1; s < 8; s++) best = (total[s] > best) ? total[s] : best;
    for (int s = 0; s < 8; s++) beta[k * 8 + s] = total[s] - best;

    // backward and extrinsic
    for (int j = k - 1; j >= 0; j--) begin
      best = alpha[j * 8];
      for (int s = 1; s < 8; s++) best = (alpha[j * 8 + s] > best) ? alpha[j * 8 + s] : best;
      for (int s = 0; s < 8; s++) begin
        for (int u = 0; u < 2; u++) begin
          lambda[u][s] = alpha[j * 8 + s] - best + ((par_bit[s][u] == 0) ? par[j] : 0)
                       + beta[(j + 1) * 8 + nxt[s][u]] - beta[(j + 1) * 8];
        end
        beta[j * 8 + s] = ref_maxs(max_log,
            beta[(j + 1) * 8 + nxt[s][0]] + g[j] + ((par_bit[s][0] == 0) ? par[j] : 0),
            beta[(j + 1) * 8 + nxt[s][1]] + ((par_bit[s][1] == 0) ? par[j] : 0));
      end
      le = ref_max8(max_log, lambda[0]) - ref_max8(max_log, lambda[1]);
      if (max_log) le = (le * scale + 8) >>> 4;
      ext[j] = (le > 127) ? 127 : (le < -127) ? -127 : le;
      hard[j] = (g[j] + ref_max8(max_log, lambda[0]) - ref_max8(max_log, lambda[1]) < 0);
    end
  endfunction

  // Repeated calls with the same inputs make every boundary vector exact, so
  // the windowed decoder must then match the full-block one stage for stage.
  function automatic int siso_mismatches(int k, bit max_log, int scale, int dec, real es_n0_db, int repeats);
    stn_siso_model siso;
    bit            c[];
    int            d0[];
    int            d1[];
    int            d2[];
    bit            e_bits[];
    byte           llr[];
    int            sys[];
    int            par[];
    int            apr[];
    bit            hard_prev[];
    int            tail[6];
    int            ext[];
    bit            hard[];
    bit            changed[];
    int            ref_ext[];
    bit            ref_hard[];
    int            mismatches;
    stn_channel::make_block(k, 0, 0, 0, c);
    stn_channel::encode(k, 0, stn_qpp_table::f1_for(k), stn_qpp_table::f2_for(k), c, d0, d1, d2);
    // systematic, parity 1, then the tail of decoder 1
    e_bits = new[2 * k + 6];
    for (int j = 0; j < k; j++) begin
      e_bits[j] = d0[j][0];
      e_bits[k + j] = d1[j][0];
    end
    for (int i = 0; i < 2; i++) begin
      e_bits[2 * k + 3 * i] = d0[k + i][0];
      e_bits[2 * k + 3 * i + 1] = d1[k + i][0];
      e_bits[2 * k + 3 * i + 2] = d2[k + i][0];
    end
    stn_channel::channel(e_bits, es_n0_db, $urandom, llr);
    sys = new[k];
    par = new[k];
    apr = new[k];
    hard_prev = new[k];
    for (int j = 0; j < k; j++) begin
      sys[j] = stn_rm_model::sat(int'(llr[j]), 31);
      par[j] = stn_rm_model::sat(int'(llr[k + j]), 31);
      apr[j] = $urandom_range(120, 0) - 60;
    end
    for (int i = 0; i < 6; i++) tail[i] = stn_rm_model::sat(int'(llr[2 * k + i]), 31);
    siso = new(k, max_log, scale);
    siso.half_iteration(dec, 1'b0, 1'b1, sys, par, apr, hard_prev, tail, ext, hard, changed);
    for (int i = 0; i < repeats; i++)
      siso.half_iteration(dec, 1'b0, 1'b0, sys, par, apr, hard_prev, tail, ext, hard, changed);
    reference_siso(k, max_log, scale, sys, par, apr, tail, ref_ext, ref_hard);
    mismatches = 0;
    for (int j = 0; j < k; j++) if (ext[j] != ref_ext[j] || hard[j] != ref_hard[j]) mismatches++;
    return mismatches;
  endfunction

  function automatic void test_siso_exact();
    int sizes[3] = '{40, 200, 1024};
    int windows;
    int count;
    foreach (sizes[i]) begin
      windows = (sizes[i] / 4 + 31) / 32;
      for (int mode = 0; mode < 3; mode++) begin
        for (int dec = 0; dec < 2; dec++) begin
          count = siso_mismatches(sizes[i], mode != 0, (mode == 2) ? 11 : 16, dec, -1.0, 4 * windows + 2);
          expect_true(count == 0, $sformatf("K %0d mode %0d decoder %0d: %0d stages differ", sizes[i], mode, dec, count));
        end
      end
    end
    // without the repeats the boundaries are approximate, so the comparison must see it
    count = siso_mismatches(1024, 1'b0, 16, 0, -1.0, 0);
    expect_true(count > 0, "first pass differs from the full-block decoder");
    close_test("siso_exact");
  endfunction

  function automatic void test_siso_high_snr();
    stn_siso_model siso;
    bit            c[];
    int            d0[];
    int            d1[];
    int            d2[];
    int            sys[];
    int            par[];
    int            apr[];
    bit            hard_prev[];
    int            tail[6];
    int            ext[];
    bit            hard[];
    bit            changed[];
    int            k;
    k = 6144;
    stn_channel::make_block(k, 0, 0, 0, c);
    stn_channel::encode(k, 0, stn_qpp_table::f1_for(k), stn_qpp_table::f2_for(k), c, d0, d1, d2);
    sys = new[k];
    par = new[k];
    apr = new[k];
    hard_prev = new[k];
    for (int j = 0; j < k; j++) begin
      sys[j] = (d0[j] != 0) ? -12 : 12;
      par[j] = (d1[j] != 0) ? -12 : 12;
    end
    tail = '{(d0[k] != 0) ? -12 : 12, (d1[k] != 0) ? -12 : 12, (d2[k] != 0) ? -12 : 12,
             (d0[k + 1] != 0) ? -12 : 12, (d1[k + 1] != 0) ? -12 : 12, (d2[k + 1] != 0) ? -12 : 12};
    for (int mode = 0; mode < 2; mode++) begin
      siso = new(k, mode == 1, 11);
      siso.half_iteration(0, 1'b1, 1'b1, sys, par, apr, hard_prev, tail, ext, hard, changed);
      for (int j = 0; j < k; j++) begin
        expect_true(hard[j] == c[j], $sformatf("mode %0d stage %0d decision", mode, j));
        expect_true(changed[j], "changed forced in the first half-iteration");
        expect_true((ext[j] > 0) == (c[j] == 0), $sformatf("mode %0d stage %0d extrinsic sign", mode, j));
      end
    end
    close_test("siso_high_snr");
  endfunction

  // DECODING
  function automatic void test_decode_noiseless();
    int            sizes[3] = '{40, 1056, 6144};
    desc_t         d;
    stn_job_result r;
    byte           sent[];
    foreach (sizes[i]) begin
      for (int mode = 0; mode < 2; mode++) begin
        d = full_rate_desc(sizes[i], mode == 1, 8, 1'b1, 0);
        r = decode_block(d, NOISELESS, 0, sent);
        expect_true(r.status == STATUS_OK && r.crc == CRC_PASS && r.stop == STOP_CRC && r.half_iters <= 2,
                    $sformatf("K %0d mode %0d: %s", sizes[i], mode, r.describe()));
        expect_true(same_bytes(r.decoded, sent), $sformatf("K %0d mode %0d decoded bits", sizes[i], mode));
        expect_true(r.sb_out.size() == 0, "no soft buffer without SB_WRITE");
      end
    end
    close_test("decode_noiseless");
  endfunction

  function automatic void test_decode_noisy();
    desc_t         d;
    stn_job_result r;
    byte           sent[];
    int            total_half;
    int            sizes[3] = '{40, 512, 2048};
    foreach (sizes[i]) begin
      for (int mode = 0; mode < 2; mode++) begin
        total_half = 0;
        for (int frame = 0; frame < 4; frame++) begin
          d = full_rate_desc(sizes[i], mode == 1, 8, 1'b1, 0);
          r = decode_block(d, (sizes[i] == 40) ? 0.0 : -2.5, 1000 * i + 10 * mode + frame, sent);
          expect_true(r.status == STATUS_OK && r.crc == CRC_PASS && r.stop == STOP_CRC,
                      $sformatf("K %0d mode %0d frame %0d: %s", sizes[i], mode, frame, r.describe()));
          expect_true(same_bytes(r.decoded, sent), $sformatf("K %0d mode %0d frame %0d bits", sizes[i], mode, frame));
          total_half += r.half_iters;
        end
        expect_true(total_half > 4, $sformatf("K %0d mode %0d needed iterations", sizes[i], mode));
      end
    end
    close_test("decode_noisy");
  endfunction

  function automatic void test_decode_punctured();
    desc_t         d;
    stn_job_result r;
    byte           sent[];
    int            ncb;
    // K 1056 with filler, half rate, reduced Ncb, every rv
    for (int rv = 0; rv < 4; rv++) begin
      ncb = stn_rm_model::kw(1056) - 300;
      d = make_desc(1056, 24, 2 * 1056, ncb, rv, rv[0], 11, 8, 1'b1, 0, 16, 'h1021);
      d.sb_write = 1'b1;
      r = decode_block(d, 0.5, 77 + rv, sent);
      expect_true(r.status == STATUS_OK && r.crc == CRC_PASS && same_bytes(r.decoded, sent),
                  $sformatf("rv %0d: %s", rv, r.describe()));
      expect_true(r.sb_out.size() == ncb, $sformatf("rv %0d soft buffer of Ncb bytes", rv));
      expect_true(r.decoded.size() == (1056 - 24) / 8, "decoded byte count");
    end
    close_test("decode_punctured");
  endfunction

  function automatic void test_stop_rules();
    desc_t         d;
    stn_job_result r;
    stn_job_result r2;
    byte           sent[];

    // stopping off runs exactly the limit
    d = full_rate_desc(6144, 1'b0, 8, 1'b0, 0);
    r = decode_block(d, NOISELESS, 0, sent);
    expect_true(r.stop == STOP_LIMIT && r.half_iters == 16 && r.crc == CRC_PASS && same_bytes(r.decoded, sent),
                $sformatf("limit 8: %s", r.describe()));
    d = full_rate_desc(40, 1'b1, 3, 1'b0, 0);
    d.crc_len = 0;
    r = decode_block(d, NOISELESS, 0, sent);
    expect_true(r.stop == STOP_LIMIT && r.half_iters == 6 && r.crc == CRC_NOT_CHECKED, $sformatf("limit 3, no CRC: %s", r.describe()));
    d = full_rate_desc(40, 1'b0, 1, 1'b1, 0);
    d.crc_len = 0;
    r = decode_block(d, NOISELESS, 0, sent);
    expect_true(r.stop == STOP_LIMIT && r.half_iters == 2, $sformatf("CRC stop with L = 0: %s", r.describe()));

    // sign stability
    d = full_rate_desc(1056, 1'b0, 8, 1'b0, 1);
    r = decode_block(d, NOISELESS, 0, sent);
    expect_true(r.stop == STOP_SIGN && r.half_iters == 4 && r.crc == CRC_PASS, $sformatf("sign 1: %s", r.describe()));
    d.sign_count = 3;
    r2 = decode_block(d, NOISELESS, 0, sent);
    expect_true(r2.stop == STOP_SIGN && r2.half_iters == 8, $sformatf("sign 3: %s", r2.describe()));
    d.sign_count = 8;
    r2 = decode_block(d, NOISELESS, 0, sent);
    expect_true(r2.stop == STOP_LIMIT && r2.half_iters == 16, $sformatf("sign 8 never reached: %s", r2.describe()));
    d = full_rate_desc(1056, 1'b0, 8, 1'b1, 1);
    r = decode_block(d, NOISELESS, 0, sent);
    expect_true(r.stop == STOP_CRC, $sformatf("CRC before sign: %s", r.describe()));

    // sign stability in noise stops later than the CRC
    d = full_rate_desc(2048, 1'b0, 8, 1'b1, 0);
    r = decode_block(d, -2.5, 4242, sent);
    d.crc_stop = 1'b0;
    d.sign_count = 1;
    r2 = decode_block(d, -2.5, 4242, sent);
    expect_true(r.stop == STOP_CRC && r2.stop == STOP_SIGN && r2.half_iters > r.half_iters && r2.half_iters % 2 == 0,
                $sformatf("noisy CRC %0d, sign %0d half-iterations", r.half_iters, r2.half_iters));

    // failure at the limit
    d = full_rate_desc(1056, 1'b0, 2, 1'b1, 1);
    r = decode_block(d, -9.0, 99, sent);
    expect_true(r.status == STATUS_OK && r.stop == STOP_LIMIT && r.crc == CRC_FAIL && r.half_iters == 4 &&
                r.decoded.size() == 132, $sformatf("limit with CRC failure: %s", r.describe()));
    close_test("stop_rules");
  endfunction

  // Decode loop written again around explicitly built SISO models, with the
  // QPP by recursive additions, against the whole job
  function automatic void test_job_plumbing();
    int            sizes[2] = '{40, 1056};
    desc_t         d;
    stn_job_result r;
    stn_siso_model siso;
    bit            c[];
    byte           llr[];
    byte           none[];
    byte           sb[];
    byte           packed_bits[];
    int            d0[];
    int            d1[];
    int            d2[];
    int            interleaver[];
    int            x_ext[];
    bit            x_hard[];
    int            sys[];
    int            par[];
    int            apr[];
    bit            hard_prev[];
    int            tail[2][6];
    int            ext[];
    bit            hard[];
    bit            changed[];
    int            k;
    int            step;
    int            position;
    foreach (sizes[i]) begin
      k = sizes[i];
      interleaver = new[k];
      step = (stn_qpp_table::f1_for(k) + stn_qpp_table::f2_for(k)) % k;
      for (int j = 1; j < k; j++) begin
        interleaver[j] = (interleaver[j-1] + step) % k;
        step = (step + 2 * stn_qpp_table::f2_for(k)) % k;
      end
      for (int mode = 0; mode < 2; mode++) begin
        for (int frame = 0; frame < 2; frame++) begin
          d = full_rate_desc(k, mode == 1, 3, 1'b0, 0);
          transmit(d, (k == 40) ? -1.0 : -4.0, 500 + 10 * mode + frame, c, llr);
          r = stn_job_model::run(d, std_perm, llr);
          stn_rm_model::recover(k, 0, int'(d.e), int'(d.ncb), 0, std_perm, llr, none, d0, d1, d2, sb);
          siso = new(k, mode == 1, int'(d.ext_scale));
          x_ext = new[k];
          x_hard = new[k];
          sys = new[k];
          par = new[k];
          apr = new[k];
          hard_prev = new[k];
          tail[0] = '{d0[k], d1[k], d2[k], d0[k + 1], d1[k + 1], d2[k + 1]};
          tail[1] = '{d0[k + 2], d1[k + 2], d2[k + 2], d0[k + 3], d1[k + 3], d2[k + 3]};
          for (int h = 1; h <= 6; h++) begin
            for (int j = 0; j < k; j++) begin
              position = (h % 2 == 1) ? j : interleaver[j];
              sys[j] = d0[position];
              par[j] = (h % 2 == 1) ? d1[j] : d2[j];
              apr[j] = x_ext[position];
              hard_prev[j] = x_hard[position];
            end
            siso.half_iteration(1 - h % 2, h == 1, h <= 2, sys, par, apr, hard_prev, tail[1 - h % 2],
                                ext, hard, changed);
            for (int j = 0; j < k; j++) begin
              position = (h % 2 == 1) ? j : interleaver[j];
              x_ext[position] = ext[j];
              x_hard[position] = hard[j];
            end
          end
          stn_turbo_model::pack(k, 0, x_hard, packed_bits);
          expect_true(r.half_iters == 6 && r.stop == STOP_LIMIT, $sformatf("K %0d mode %0d: %s", k, mode, r.describe()));
          expect_true(same_bytes(r.decoded, packed_bits), $sformatf("K %0d mode %0d frame %0d decisions", k, mode, frame));
        end
      end
    end
    close_test("job_plumbing");
  endfunction

  function automatic void test_output_format();
    bit  hard[];
    byte bytes[];
    hard = new[40];
    foreach (hard[i]) hard[i] = (i == 3) || (i == 4) || (i == 11) || (i == 39);
    stn_turbo_model::pack(40, 3, hard, bytes);
    expect_true(bytes.size() == 5, "37 bits give 5 bytes");
    expect_true(bytes[0] == 8'h03 && bytes[1] == 8'h01 && bytes[2] == 0 && bytes[3] == 0 && bytes[4] == 8'h10,
                $sformatf("packing %p", bytes));
    close_test("output_format");
  endfunction

  // ESD-OFF DIGEST
  // Blocks from a seeded generator, so the digest does not depend on the
  // order of the tests
  function automatic void seeded_job(desc_t d, real es_n0_db, int unsigned seed, output bit c[], output byte llr[],
      input int block_seed = -1);
    stn_rng rng;
    int     d0[];
    int     d1[];
    int     d2[];
    bit     e_bits[];
    rng = new(longint'((block_seed < 0) ? seed : block_seed) + 64'd977);
    c = new[int'(d.k)];
    for (int n = int'(d.f); n < int'(d.k); n++) c[n] = rng.next32() >> 31;
    stn_channel::encode(int'(d.k), int'(d.f), int'(d.f1), int'(d.f2), c, d0, d1, d2);
    stn_channel::rate_match(int'(d.k), int'(d.f), int'(d.e), int'(d.ncb), int'(d.rv), std_perm, d0, d1, d2, e_bits);
    stn_channel::channel(e_bits, es_n0_db, seed, llr);
  endfunction

  function automatic int unsigned fold(int unsigned hash, int value);
    return (hash ^ value) * 32'd16777619;
  endfunction

  // Results of eight jobs folded into one number, ESD optionally enabled
  // with a start iteration beyond the limit
  function automatic int unsigned off_digest(bit esd_late);
    desc_t         d;
    stn_job_result r;
    bit            c[];
    byte           llr[];
    int unsigned   hash;
    int            sizes[4] = '{40, 1056, 2048, 512};
    real           points[4] = '{-1.0, -4.0, -3.6, 0.0};
    hash = 32'd2166136261;
    foreach (sizes[i]) begin
      for (int mode = 0; mode < 2; mode++) begin
        if (i < 3) begin
          d = make_desc(sizes[i], 0, stn_rm_model::max_e(sizes[i], 0, stn_rm_model::kw(sizes[i])),
                        stn_rm_model::kw(sizes[i]), 0, mode == 1, mode ? 11 : 7, 4, mode == 1, mode, 24, CRC24A);
        end else begin
          d = make_desc(sizes[i], 16, 2 * sizes[i], stn_rm_model::kw(sizes[i]) - 40, 2, mode == 1, 13, 3, 1'b0, 0, 16, 'h1021);
          d.sb_write = 1'b1;
        end
        if (esd_late) begin
          d.esd_en = 1'b1;
          d.esd_start = ITER_W'(int'(d.iter_limit) + 1);
          d.esd_threshold = 8'd3;
        end
        seeded_job(d, points[i], 31 * i + mode + 5, c, llr);
        r = stn_job_model::run(d, std_perm, llr);
        hash = fold(hash, int'(r.status));
        hash = fold(hash, int'(r.stop));
        hash = fold(hash, int'(r.crc));
        hash = fold(hash, r.half_iters);
        foreach (r.decoded[n]) hash = fold(hash, int'(r.decoded[n]));
        foreach (r.sb_out[n]) hash = fold(hash, int'(r.sb_out[n]));
      end
    end
    return hash;
  endfunction

  // EARLY STATE DECISION
  function automatic int trellis_next(int s, int u);
    return 4 * (u ^ ((s >> 1) & 1) ^ (s & 1)) + (s >> 1);
  endfunction

  // Look-ups, candidate test, decided bits and word format against the trellis
  function automatic void test_esd_pieces();
    bit [7:0] reach[3];
    bit [7:0] from[3];
    int       alpha[8];
    int       v[8];
    int       states[4];
    int       back[4];
    for (int s = 0; s < 8; s++) begin
      reach = '{default: '0};
      from = '{default: '0};
      for (int u1 = 0; u1 < 2; u1++) begin
        reach[1][trellis_next(s, u1)] = 1'b1;
        for (int u2 = 0; u2 < 2; u2++) reach[2][trellis_next(trellis_next(s, u1), u2)] = 1'b1;
      end
      for (int p = 0; p < 8; p++) begin
        for (int u1 = 0; u1 < 2; u1++) begin
          if (trellis_next(p, u1) == s) from[1][p] = 1'b1;
          for (int u2 = 0; u2 < 2; u2++) if (trellis_next(trellis_next(p, u1), u2) == s) from[2][p] = 1'b1;
        end
      end
      for (int steps = 1; steps <= 2; steps++) begin
        expect_true(stn_esd_model::forward_set(s, steps) == reach[steps], $sformatf("F_%0d(%0d)", steps, s));
        expect_true(stn_esd_model::backward_set(s, steps) == from[steps], $sformatf("B_%0d(%0d)", steps, s));
      end
      for (int u = 0; u < 2; u++)
        expect_true(stn_esd_model::decided_bit(s, trellis_next(s, u)) == u[0], $sformatf("decided bit from %0d input %0d", s, u));
    end
    expect_true(stn_esd_model::forward_set(0, 1) == 8'h11 && stn_esd_model::forward_set(5, 2) == 8'hAA, "F by hand");
    expect_true(stn_esd_model::backward_set(3, 1) == 8'hC0 && stn_esd_model::backward_set(1, 2) == 8'hF0, "B by hand");

    // P_k: no term, each term alone, and a pair that leaves one state
    expect_true(stn_esd_model::possible(-1, -1, -1, -1) == 8'hFF, "P with no decided neighbour");
    expect_true(stn_esd_model::possible(-1, 6, -1, -1) == 8'h88, "P from k - 1 = 6");
    expect_true(stn_esd_model::possible(2, -1, -1, -1) == 8'h55, "P from k - 2 = 2");
    expect_true(stn_esd_model::possible(-1, -1, 5, -1) == 8'h0C, "P from k + 1 = 5");
    expect_true(stn_esd_model::possible(-1, -1, -1, 7) == 8'hF0, "P from k + 2 = 7");
    expect_true(stn_esd_model::possible(-1, 6, 5, -1) == 8'h08, "P from k - 1 = 6 and k + 1 = 5");
    expect_true(stn_esd_model::possible(-1, 6, 0, -1) == 8'h00, "P of contradicting neighbours");

    // candidate: one zero, every other state strictly below -T
    alpha = '{-41 & 1023, -200 & 1023, 0, -41 & 1023, -300 & 1023, -128 & 1023, -60 & 1023, -41 & 1023};
    expect_true(stn_esd_model::candidate(alpha, 40) == 2, "candidate at T 40");
    expect_true(stn_esd_model::candidate(alpha, 41) == -1, "-41 is not below -41");
    expect_true(stn_esd_model::candidate(alpha, 0) == 2, "T 0");
    alpha[5] = 0;
    expect_true(stn_esd_model::candidate(alpha, 10) == -1, "two zeros");
    alpha = '{-256 & 1023, -255 & 1023, -511 & 1023, -400 & 1023, 0, -300 & 1023, -256 & 1023, -260 & 1023};
    expect_true(stn_esd_model::candidate(alpha, 255) == -1 && stn_esd_model::candidate(alpha, 254) == 4, "T 255");

    // stored vector: decided, masked and unmasked states
    alpha = '{0, -20 & 1023, -130 & 1023, -5 & 1023, -128 & 1023, -3 & 1023, -500 & 1023, -1 & 1023};
    stn_esd_model::stored_vector(alpha, 3, 8'h01, v);
    expect_true(v == '{-128 & 1023, -128 & 1023, -128 & 1023, 0, -128 & 1023, -128 & 1023, -128 & 1023, -128 & 1023},
                "implied vector of a decided stage");
    stn_esd_model::stored_vector(alpha, -1, 8'h0F, v);
    expect_true(v == '{0, -20 & 1023, -130 & 1023, -5 & 1023, -128 & 1023, -128 & 1023, -500 & 1023, -128 & 1023},
                $sformatf("masked vector %p", v));
    stn_esd_model::stored_vector(alpha, -1, 8'hFF, v);
    expect_true(v == alpha, "all states possible");

    // word format, stage j in bits 4(j mod 4) + 3 down to 4(j mod 4)
    states = '{5, -1, 0, 7};
    expect_true(stn_esd_model::pack_word(states) == 16'hF80D, $sformatf("word %h", stn_esd_model::pack_word(states)));
    stn_esd_model::unpack_word(16'hF80D, back);
    expect_true(back == states, "unpacked word");
    stn_esd_model::unpack_word(16'h0705, back);
    expect_true(back == '{-1, -1, -1, -1}, "flags clear, states ignored");
    close_test("esd_pieces");
  endfunction

  function automatic void test_esd_off_identical();
    // digest of the same eight jobs from the model before early state decision
    expect_true(off_digest(1'b0) == 32'h9DA6B8A5, $sformatf("ESD off digest 0x%08h", off_digest(1'b0)));
    expect_true(off_digest(1'b1) == 32'h9DA6B8A5, "ESD starting beyond the limit");
    close_test("esd_off_identical");
  endfunction

  // Decode loop around one SISO model with early state decision, checking the
  // decision rules pass by pass. Returns the decisions of the last half-iteration.
  function automatic void esd_loop(desc_t d, input byte llr[], input bit c[], int half_iters,
      output bit x_hard[], output int bits_right, output int bits_wrong);
    stn_siso_model siso;
    byte           none[];
    byte           sb[];
    int            k;
    int            w;
    int            d0[];
    int            d1[];
    int            d2[];
    int            interleaver[];
    int            x_ext[];
    bit            x_flag[];
    int            sys[];
    int            par[];
    int            apr[];
    bit            hard_prev[];
    bit            flag_prev[];
    int            tail[2][6];
    int            ext[];
    bit            hard[];
    bit            changed[];
    bit            flag[];
    int            earlier[2][];
    int            now;
    int            position;
    int            dec;
    int            start;
    int            decided;
    int            segment_decided;
    int            gained;
    bit            max_log;
    int            own;
    bit            word_gain;
    bit            word_used;
    int            used_words;
    k = int'(d.k);
    w = k / 4;
    start = int'(d.esd_start);
    stn_rm_model::recover(k, int'(d.f), int'(d.e), int'(d.ncb), int'(d.rv), std_perm, llr, none, d0, d1, d2, sb);
    interleaver = new[k];
    for (int j = 0; j < k; j++) interleaver[j] = stn_qpp_table::pi(k, int'(d.f1), int'(d.f2), j);
    // the mode goes through a variable, see the tool note of the model
    max_log = (d.mode == MODE_MAX_LOG);
    siso = new(k, max_log, int'(d.ext_scale));
    x_ext = new[k];
    x_hard = new[k];
    x_flag = new[k];
    sys = new[k];
    par = new[k];
    apr = new[k];
    hard_prev = new[k];
    flag_prev = new[k];
    earlier[0] = new[k];
    earlier[1] = new[k];
    foreach (earlier[i, j]) earlier[i][j] = -1;
    tail[0] = '{d0[k], d1[k], d2[k], d0[k + 1], d1[k + 1], d2[k + 1]};
    tail[1] = '{d0[k + 2], d1[k + 2], d2[k + 2], d0[k + 3], d1[k + 3], d2[k + 3]};
    bits_right = 0;
    bits_wrong = 0;
    for (int h = 1; h <= half_iters; h++) begin
      dec = 1 - h % 2;
      for (int j = 0; j < k; j++) begin
        position = (dec == 0) ? j : interleaver[j];
        sys[j] = d0[position];
        par[j] = (dec == 0) ? d1[j] : d2[j];
        apr[j] = x_ext[position];
        hard_prev[j] = x_hard[position];
        flag_prev[j] = x_flag[position];
      end
      siso.half_iteration_esd(dec, h == 1, h <= 2, h >= 2 * start - 1, h == 2 * start - 1 || h == 2 * start,
                              int'(d.esd_threshold), sys, par, apr, hard_prev, flag_prev, tail[dec],
                              ext, hard, changed, flag);
      decided = 0;
      for (int t = 0; t < 4; t++) begin
        gained = 0;
        used_words = 0;
        segment_decided = 0;
        for (int i = 0; i < (w + 3) / 4; i++) begin
          word_gain = 1'b0;
          word_used = 1'b0;
          for (int j = 4 * i; j < 4 * i + 4 && j < w; j++) begin
            now = siso.decided_state(dec, t * w + j);
            if (now >= 0 && earlier[dec][t * w + j] < 0) word_gain = 1'b1;
            if (earlier[dec][t * w + j] >= 0) word_used = 1'b1;
          end
          if (word_gain) gained++;
          if (word_used) used_words++;
        end
        for (int j = 0; j < w; j++) begin
          position = t * w + j;
          now = siso.decided_state(dec, position);
          if (now >= 0) begin
            decided++;
            segment_decided++;
          end
          expect_true(h >= 2 * start - 1 || now < 0, $sformatf("h %0d decision before the start", h));
          expect_true(j >= 2 || now < 0, $sformatf("h %0d decoder %0d stage %0d decided at local index %0d", h, dec + 1, position, j));
          expect_true(earlier[dec][position] < 0 || earlier[dec][position] == now,
                      $sformatf("h %0d stage %0d decision changed", h, position));
          if (now >= 0 && j + 1 < w && siso.decided_state(dec, position + 1) >= 0)
            expect_true(stn_esd_model::connected(now, siso.decided_state(dec, position + 1)),
                        $sformatf("h %0d decoder %0d stages %0d and %0d not joined", h, dec + 1, position, position + 1));
          if (now >= 0 && t == 0 && j == 2)
            expect_true(stn_esd_model::forward_set(0, 2)[now],
                        $sformatf("h %0d decoder %0d stage 2 in state %0d, not reached from state 0", h, dec + 1, now));
          if (now >= 0 && j + 2 < w && siso.decided_state(dec, position + 2) >= 0)
            expect_true(stn_esd_model::forward_set(now, 2)[siso.decided_state(dec, position + 2)],
                        $sformatf("h %0d decoder %0d stages %0d and %0d not joined", h, dec + 1, position, position + 2));

          // output word by precedence
          own = (now >= 0 && j + 1 < w && siso.decided_state(dec, position + 1) >= 0)
                ? int'(stn_esd_model::decided_bit(now, siso.decided_state(dec, position + 1))) : -1;
          if (own >= 0) begin
            expect_true(flag[position] && hard[position] == own[0] && ext[position] == (own ? -127 : 127),
                        $sformatf("h %0d stage %0d own decided bit", h, position));
            if (own[0] == c[(dec == 0) ? position : interleaver[position]]) bits_right++;
            else bits_wrong++;
          end else if (h > 1 && flag_prev[position]) begin
            expect_true(flag[position] && hard[position] == hard_prev[position] && ext[position] == apr[position]
                        && !changed[position], $sformatf("h %0d stage %0d flagged word passed on", h, position));
          end else begin
            expect_true(!flag[position], $sformatf("h %0d stage %0d flagged without a decision", h, position));
          end
          expect_true(changed[position] == (h == 1 || hard[position] != hard_prev[position]),
                      $sformatf("h %0d stage %0d changed flag", h, position));
        end
        expect_true(siso.metric_stages[t] == w - segment_decided,
                    $sformatf("h %0d engine %0d metric stages %0d, decided %0d", h, t, siso.metric_stages[t], segment_decided));
        expect_true(siso.dstate_writes[t] == ((h < 2 * start - 1) ? 0 : gained),
                    $sformatf("h %0d engine %0d decided-state writes %0d, expected %0d", h, t, siso.dstate_writes[t], gained));
        expect_true(siso.dstate_reads[t] == ((h < 2 * start + 1) ? 0 : used_words),
                    $sformatf("h %0d engine %0d decided-state reads %0d, expected %0d", h, t, siso.dstate_reads[t],
                              used_words));
      end
      expect_true(siso.metric_stages.sum() == k - decided,
                  $sformatf("h %0d metric stages %0d, decided %0d", h, siso.metric_stages.sum(), decided));
      expect_true(siso.decided_total == decided, "decided total");
      for (int j = 0; j < k; j++) earlier[dec][j] = siso.decided_state(dec, j);

      for (int j = 0; j < k; j++) begin
        position = (dec == 0) ? j : interleaver[j];
        x_ext[position] = ext[j];
        x_hard[position] = hard[j];
        x_flag[position] = flag[j];
      end
    end
  endfunction

  // Strong channel, decisions from iteration 1: many decided stages, every
  // rule checked pass by pass, and the whole job agrees with the loop
  function automatic void test_esd_strong();
    desc_t         d;
    stn_job_result r;
    bit            c[];
    byte           llr[];
    bit            x_hard[];
    byte           packed_bits[];
    int            right;
    int            wrong;
    int            sizes[3] = '{40, 1056, 6144};
    foreach (sizes[i]) begin
      for (int mode = 0; mode < 2; mode++) begin
        d = full_rate_desc(sizes[i], mode == 1, 3, 1'b0, 0);
        d.esd_en = 1'b1;
        d.esd_start = 1;
        d.esd_threshold = 8'd48;
        seeded_job(d, (sizes[i] == 40) ? 2.0 : -1.5, 700 + 10 * i + mode, c, llr);
        esd_loop(d, llr, c, 6, x_hard, right, wrong);
        r = stn_job_model::run(d, std_perm, llr);
        stn_turbo_model::pack(sizes[i], 0, x_hard, packed_bits);
        expect_true(r.half_iters == 6 && same_bytes(r.decoded, packed_bits), $sformatf("K %0d mode %0d job against the loop: %s", sizes[i], mode, r.describe()));
        expect_true(r.trace.half[5].decided_total > sizes[i] / 2,
                    $sformatf("K %0d mode %0d: %0d stages decided", sizes[i], mode, r.trace.half[5].decided_total));
        expect_true(right > 0 && wrong == 0, $sformatf("K %0d mode %0d decided bits %0d right %0d wrong", sizes[i], mode, right, wrong));
        stn_turbo_model::pack(sizes[i], 0, c, packed_bits);
        expect_true(same_bytes(r.decoded, packed_bits), $sformatf("K %0d mode %0d decoded", sizes[i], mode));
      end
    end

    // Low thresholds in max-log accept candidates that only the check against
    // this pass's decisions of k - 1 and k - 2 can refuse
    for (int low = 0; low < 4; low++) begin
      d = full_rate_desc(1056, 1'b1, 2, 1'b0, 0);
      d.esd_en = 1'b1;
      d.esd_start = 1;
      d.esd_threshold = (low < 2) ? 8'd0 : 8'd10;
      seeded_job(d, (low % 2 == 0) ? -2.0 : 1.0, 600 + low, c, llr);
      esd_loop(d, llr, c, 4, x_hard, right, wrong);
      expect_true(right + wrong > 1056 / 2, $sformatf("threshold %0d decides", d.esd_threshold));
    end

    // S = 2: nothing is read or written before half-iteration 3
    d = full_rate_desc(1056, 1'b0, 4, 1'b0, 0);
    d.esd_en = 1'b1;
    d.esd_start = 2;
    d.esd_threshold = 8'd24;
    seeded_job(d, -2.5, 808, c, llr);
    esd_loop(d, llr, c, 8, x_hard, right, wrong);
    expect_true(right > 0, "S 2 decides");
    close_test("esd_strong");
  endfunction

  // Known start state. With the decoder's input limits the odd states of stage 2 stay at
  // least 66 below the best even state (an exhaustive search of G and Lp at stages 0 and
  // 1), so no odd candidate can arise there. What the rule changes is the floor of the
  // states outside P_1 and P_2 in the vector of the backward unit, which moves the
  // extrinsics of stages 1 and 2 in every pass with decisions, even when no stage is
  // decided. Weak inputs at stages 0 and 1 leave some of those states a few steps above
  // the floor, and strong inputs from stage 2 on follow a path out of state 1, so the
  // backward metrics make them count.
  function automatic void test_esd_start_state();
    localparam int K40 = 40;
    int  sys[];
    int  par[];
    int  apr[];
    bit  hard_prev[];
    bit  none[];
    int  tail[6];
    int  ext[2][];
    bit  hard[];
    bit  changed[];
    bit  flag[];
    int  state;
    int  feedback;
    stn_siso_model siso;
    sys = new[K40];
    par = new[K40];
    apr = new[K40];
    hard_prev = new[K40];
    tail = '{0, 0, 0, 0, 0, 0};
    state = 1;
    for (int j = 0; j < K40; j++) begin
      sys[j] = (j == 0) ? -10 : (j == 1) ? 0 : 31;
      apr[j] = (j < 2) ? 0 : 127;
      par[j] = (j == 0) ? 10 : 0;
      if (j >= 2) begin
        feedback = ((state >> 1) & 1) ^ (state & 1);
        par[j] = ((feedback ^ (state >> 2) ^ (state & 1)) == 0) ? 31 : -31;
        state = 4 * feedback + (state >> 1);
      end
    end

    for (int dec = 0; dec < 2; dec++) begin
      // decisions on with a threshold that no stage meets, against decisions off
      siso = new(K40, 1'b0, 16);
      siso.half_iteration_esd(dec, 1'b0, 1'b1, 1'b1, 1'b1, 255, sys, par, apr, hard_prev, none, tail,
                              ext[1], hard, changed, flag);
      expect_true(siso.decided_total == 0, "threshold 255 decides nothing");
      siso = new(K40, 1'b0, 16);
      siso.half_iteration(dec, 1'b0, 1'b1, sys, par, apr, hard_prev, tail, ext[0], hard, changed);
      for (int j = 0; j < K40; j++) begin
        if (j != 1 && j != 2)
          expect_true(ext[0][j] == ext[1][j], $sformatf("decoder %0d: stage %0d extrinsic %0d without and %0d with decisions",
                                                       dec + 1, j, ext[0][j], ext[1][j]));
      end
      expect_true(ext[0][1] != ext[1][1] && ext[0][2] != ext[1][2],
                  $sformatf("decoder %0d: extrinsics of stages 1 and 2 are %0d, %0d without and %0d, %0d with decisions",
                            dec + 1, ext[0][1], ext[0][2], ext[1][1], ext[1][2]));

      // at the lowest threshold only even states are decided at stage 2
      siso = new(K40, 1'b0, 16);
      siso.half_iteration_esd(dec, 1'b0, 1'b1, 1'b1, 1'b1, 0, sys, par, apr, hard_prev, none, tail,
                              ext[1], hard, changed, flag);
      expect_true(siso.decided_state(dec, 0) < 0 && siso.decided_state(dec, 1) < 0, "stages 0 and 1 undecided");
      expect_true(siso.decided_state(dec, 2) < 0 || stn_esd_model::forward_set(0, 2)[siso.decided_state(dec, 2)],
                  $sformatf("decoder %0d: stage 2 decided in state %0d", dec + 1, siso.decided_state(dec, 2)));
    end
    close_test("esd_start_state");
  endfunction

  // A decoder that derives its own bit overrides a flagged word it read, and
  // passes on a flagged word where it has none
  function automatic void test_esd_precedence();
    stn_siso_model siso;
    bit            c[];
    int            d0[];
    int            d1[];
    int            d2[];
    int            sys[];
    int            par[];
    int            apr[];
    bit            hard_prev[];
    bit            flag_prev[];
    int            tail[6];
    int            ext[];
    bit            hard[];
    bit            changed[];
    bit            flag[];
    int            k;
    int            w;
    int            own;
    int            overridden;
    int            kept;
    int            state;
    int            state_next;
    k = 1056;
    w = k / 4;
    stn_channel::make_block(k, 0, 0, 0, c);
    stn_channel::encode(k, 0, stn_qpp_table::f1_for(k), stn_qpp_table::f2_for(k), c, d0, d1, d2);
    sys = new[k];
    par = new[k];
    apr = new[k];
    hard_prev = new[k];
    flag_prev = new[k];
    for (int j = 0; j < k; j++) begin
      sys[j] = (d0[j] != 0) ? -20 : 20;
      par[j] = (d1[j] != 0) ? -20 : 20;
      // every fifth word flagged with the wrong bit
      flag_prev[j] = (j % 5 == 0);
      hard_prev[j] = flag_prev[j] ? !c[j] : c[j];
      apr[j] = flag_prev[j] ? (hard_prev[j] ? -127 : 127) : 0;
    end
    tail = '{(d0[k] != 0) ? -20 : 20, (d1[k] != 0) ? -20 : 20, (d2[k] != 0) ? -20 : 20,
             (d0[k + 1] != 0) ? -20 : 20, (d1[k + 1] != 0) ? -20 : 20, (d2[k + 1] != 0) ? -20 : 20};
    // decisions of an earlier pass persist against the flagged words of the other decoder
    siso = new(k, 1'b0, 16);
    siso.half_iteration_esd(0, 1'b1, 1'b1, 1'b1, 1'b1, 30, sys, par, apr, hard_prev, flag_prev, tail,
                            ext, hard, changed, flag);
    expect_true(siso.decided_total > k / 2, $sformatf("%0d stages decided in the first pass", siso.decided_total));
    siso.half_iteration_esd(0, 1'b0, 1'b0, 1'b1, 1'b0, 30, sys, par, apr, hard_prev, flag_prev, tail,
                            ext, hard, changed, flag);
    overridden = 0;
    kept = 0;
    for (int j = 0; j < k; j++) begin
      state = siso.decided_state(0, j);
      state_next = (j % w != w - 1) ? siso.decided_state(0, j + 1) : -1;
      own = (state >= 0 && state_next >= 0) ? int'(stn_esd_model::decided_bit(state, state_next)) : -1;
      if (own >= 0) begin
        expect_true(flag[j] && hard[j] == own[0] && ext[j] == (own ? -127 : 127) && changed[j] == (own[0] != hard_prev[j]),
                    $sformatf("stage %0d own bit", j));
        if (flag_prev[j] && own[0] != hard_prev[j]) overridden++;
      end else if (flag_prev[j]) begin
        expect_true(flag[j] && hard[j] == hard_prev[j] && ext[j] == apr[j] && !changed[j], $sformatf("stage %0d passed on", j));
        kept++;
      end else begin
        expect_true(!flag[j] && changed[j] == (hard[j] != hard_prev[j]), $sformatf("stage %0d computed word", j));
      end
    end
    expect_true(overridden > 20 && kept > 0, $sformatf("%0d flagged words overridden, %0d passed on", overridden, kept));
    expect_true(siso.decided_bits > 0 && siso.flagged_kept == kept, "statistics of the precedence");
    close_test("esd_precedence");
  endfunction

  // Decoders that disagree: parity 2 belongs to another block, so each decoder
  // writes its own bits and the job never becomes sign-stable
  function automatic void test_esd_disagree();
    desc_t           d;
    stn_decode_trace trace;
    bit              a[];
    bit              b[];
    int              a0[];
    int              a1[];
    int              a2[];
    int              b0[];
    int              b1[];
    int              b2[];
    int              d0[];
    int              d1[];
    int              d2[];
    bit              hard[];
    stop_reason_e    stop;
    crc_result_e     crc;
    int              half_iters;
    int              k;
    int              position;
    int              disagree;
    int              bit1;
    int              bit2;
    int              late_changes;
    k = 1056;
    d = full_rate_desc(k, 1'b0, 6, 1'b0, 1);
    d.crc_len = 0;
    d.esd_en = 1'b1;
    d.esd_start = 1;
    d.esd_threshold = 8'd20;
    stn_channel::make_block(k, 0, 0, 0, a);
    stn_channel::make_block(k, 0, 0, 0, b);
    stn_channel::encode(k, 0, int'(d.f1), int'(d.f2), a, a0, a1, a2);
    stn_channel::encode(k, 0, int'(d.f1), int'(d.f2), b, b0, b1, b2);
    d0 = new[k + 4];
    d1 = new[k + 4];
    d2 = new[k + 4];
    // no systematic values, the first decoder's tail from block a, the second's from b
    for (int n = 0; n < k + 4; n++) begin
      d0[n] = (n < k) ? 0 : (n < k + 2) ? (a0[n] ? -31 : 31) : (b0[n] ? -31 : 31);
      d1[n] = (n < k + 2) ? (a1[n] ? -31 : 31) : (b1[n] ? -31 : 31);
      d2[n] = (n < k || n >= k + 2) ? (b2[n] ? -31 : 31) : (a2[n] ? -31 : 31);
    end
    trace = new();
    stn_turbo_model::decode(d, d0, d1, d2, hard, stop, crc, half_iters, trace);
    disagree = 0;
    for (int j = 0; j < k - 1; j++) begin
      // decoder 1 bit j against decoder 2 at the stage that reads position j
      if (j % (k / 4) == k / 4 - 1 || trace.decided[0][j] < 0 || trace.decided[0][j + 1] < 0) continue;
      bit1 = stn_esd_model::decided_bit(trace.decided[0][j], trace.decided[0][j + 1]);
      for (int i = 0; i < k - 1; i++) begin
        position = stn_qpp_table::pi(k, int'(d.f1), int'(d.f2), i);
        if (position != j) continue;
        if (i % (k / 4) == k / 4 - 1 || trace.decided[1][i] < 0 || trace.decided[1][i + 1] < 0) break;
        bit2 = stn_esd_model::decided_bit(trace.decided[1][i], trace.decided[1][i + 1]);
        if (bit1 != bit2) disagree++;
        break;
      end
    end
    late_changes = trace.half[half_iters - 1].changed_count + trace.half[half_iters - 2].changed_count;
    expect_true(disagree > 0, $sformatf("%0d decided bits disagree", disagree));
    expect_true(stop == STOP_LIMIT && half_iters == 12 && late_changes >= 2 * disagree,
                $sformatf("stop %s after %0d, %0d late changes", stop.name(), half_iters, late_changes));
    close_test("esd_disagree");
  endfunction

  // First half-iteration rules: whatever the memory holds, a job's first
  // half-iteration and each decoder's first with decisions start clean
  function automatic void test_esd_first();
    stn_siso_model   used;
    stn_siso_model   fresh;
    desc_t           d;
    stn_job_result   r;
    stn_job_result   r2;
    bit              c[];
    byte             llr[];
    int              k;
    int              d0[];
    int              d1[];
    int              d2[];
    int              sys[];
    int              par[];
    int              apr[];
    bit              hard_prev[];
    bit              flag_prev[];
    int              tail[6];
    int              ext[2][];
    bit              hard[2][];
    bit              changed[2][];
    bit              flag[2][];
    int              found;
    k = 1056;
    stn_channel::make_block(k, 0, 0, 0, c);
    stn_channel::encode(k, 0, stn_qpp_table::f1_for(k), stn_qpp_table::f2_for(k), c, d0, d1, d2);
    sys = new[k];
    par = new[k];
    apr = new[k];
    hard_prev = new[k];
    flag_prev = new[k];
    for (int j = 0; j < k; j++) begin
      sys[j] = (d0[j] != 0) ? -20 : 20;
      par[j] = (d1[j] != 0) ? -20 : 20;
    end
    tail = '{(d0[k] != 0) ? -20 : 20, (d1[k] != 0) ? -20 : 20, (d2[k] != 0) ? -20 : 20,
             (d0[k + 1] != 0) ? -20 : 20, (d1[k + 1] != 0) ? -20 : 20, (d2[k + 1] != 0) ? -20 : 20};

    // an engine that decided many states in an earlier job
    used = new(k, 1'b0, 16);
    for (int h = 0; h < 3; h++)
      used.half_iteration_esd(0, h == 0, h == 0, 1'b1, h == 0, 30, sys, par, apr, hard_prev, flag_prev, tail,
                              ext[0], hard[0], changed[0], flag[0]);
    expect_true(used.decided_total > k / 2, $sformatf("%0d stages decided before", used.decided_total));

    // the next job starts with stale memory contents
    for (int j = 0; j < k; j++) begin
      apr[j] = $urandom_range(254, 0) - 127;
      hard_prev[j] = $urandom_range(1, 0);
      flag_prev[j] = 1'b1;
    end
    fresh = new(k, 1'b0, 16);
    used.half_iteration_esd(0, 1'b1, 1'b1, 1'b1, 1'b1, 30, sys, par, apr, hard_prev, flag_prev, tail,
                            ext[0], hard[0], changed[0], flag[0]);
    fresh.half_iteration_esd(0, 1'b1, 1'b1, 1'b1, 1'b1, 30, sys, par, apr, hard_prev, flag_prev, tail,
                             ext[1], hard[1], changed[1], flag[1]);
    expect_true(ext[0] == ext[1] && hard[0] == hard[1] && changed[0] == changed[1] && flag[0] == flag[1],
                "first half-iteration independent of the previous job");
    expect_true(used.decided_total == fresh.decided_total && used.decided_new == used.decided_total, "decisions start clean");
    for (int t = 0; t < 4; t++)
      expect_true(used.dstate_reads[t] == 0 && used.dstate_writes[t] == fresh.dstate_writes[t],
                  "first with decisions reads nothing and writes only words with decisions");
    for (int j = 0; j < k; j++) expect_true(changed[0][j], "changed forced");

    // the same job twice gives the same result
    d = full_rate_desc(1056, 1'b0, 4, 1'b1, 0);
    d.esd_en = 1'b1;
    d.esd_start = 1;
    d.esd_threshold = 8'd30;
    seeded_job(d, -3.0, 4711, c, llr);
    r = stn_job_model::run(d, std_perm, llr);
    r2 = stn_job_model::run(d, std_perm, llr);
    expect_true(r.compare(r2) == "", "repeated job");

    // states decided in the first half-iteration, then a CRC failure at the limit
    found = 0;
    for (int seed = 0; seed < 40 && found == 0; seed++) begin
      d = full_rate_desc(1056, 1'b0, 2, 1'b1, 0);
      d.esd_en = 1'b1;
      d.esd_start = 1;
      d.esd_threshold = 8'd20;
      seeded_job(d, -4.5, 9000 + seed, c, llr);
      r = stn_job_model::run(d, std_perm, llr);
      if (r.trace.half[0].decided_new > 0 && r.crc == CRC_FAIL) begin
        found++;
        // half-iterations 3 and 4 read the words that 1 and 2 wrote
        expect_true(r.stop == STOP_LIMIT && r.half_iters == 4 && r.dropped_max == 0
                    && r.access[ACC_DECIDED_RD] > 0
                    && r.access[ACC_DECIDED_RD] == r.trace.half[0].dstate_writes.sum() + r.trace.half[1].dstate_writes.sum()
                    && r.access[ACC_DECIDED_WR] >= r.access[ACC_DECIDED_RD] && r.decoded.size() == 132,
                    $sformatf("seed %0d: %s", seed, r.describe()));
      end
    end
    expect_true(found == 1, "a block with first-half-iteration decisions that fails its CRC");
    close_test("esd_first");
  endfunction

  // ACCESS COUNTERS
  function automatic void expect_counts(stn_job_result r, input longint unsigned expected[10], string what);
    acc_counter_e name;
    for (int m = 0; m < 10; m++) begin
      name = acc_counter_e'(m);
      expect_true(r.access[m] == expected[m], $sformatf("%s %s %0d, expected %0d", what, name.name(), r.access[m], expected[m]));
    end
  endfunction

  function automatic void test_counters();
    desc_t         d;
    stn_job_result r;
    byte           sent[];
    longint unsigned sum_decided;
    longint unsigned sum_gained;
    longint unsigned sum_first;

    // K 40, F 8, L 8, two iterations without stopping: W 10, NW 1, R 4
    d = make_desc(40, 8, stn_rm_model::max_e(40, 8, 192), 192, 0, 1'b0, 16, 2, 1'b0, 0, 8, 'h07);
    r = decode_block(d, NOISELESS, 0, sent);
    expect_true(r.half_iters == 4 && r.stop == STOP_LIMIT, r.describe());
    expect_counts(r, '{240, 120, 120, 160, 160, 160, 0, 0, 0, 180}, "K 40");
    expect_true(r.dropped_max == 0, "no drop at the limit");

    // worked example of the interface note, K 6144, H 12
    d = full_rate_desc(6144, 1'b0, 6, 1'b0, 0);
    r = decode_block(d, NOISELESS, 0, sent);
    expect_counts(r, '{110592, 18432, 67584, 73728, 73728, 73728, 0, 0, 4136, 76224}, "K 6144");

    // CRC stop at K 40, L 24 (R 4): the dropped half-iteration H + 1
    d = full_rate_desc(40, 1'b0, 8, 1'b1, 0);
    r = decode_block(d, NOISELESS, 0, sent);
    expect_true(r.stop == STOP_CRC && r.half_iters <= 2, r.describe());
    if (r.half_iters == 1) begin
      expect_counts(r, '{40, 120, 0, 40, 40, 40, 0, 0, 0, 48}, "K 40 CRC stop at 1");
      expect_true(r.dropped_max == 280, $sformatf("K 40 dropped bound %0d", r.dropped_max));
    end else begin
      expect_counts(r, '{120, 120, 40, 80, 80, 80, 0, 0, 0, 92}, "K 40 CRC stop at 2");
      expect_true(r.dropped_max == 240, $sformatf("K 40 dropped bound %0d", r.dropped_max));
    end
    d.esd_en = 1'b1;
    d.esd_start = 1;
    d.esd_threshold = 8'd255;
    r = decode_block(d, NOISELESS, 0, sent);
    expect_true(r.dropped_max == ((r.half_iters == 1) ? 292 : 264), $sformatf("K 40 dropped bound with ESD %0d", r.dropped_max));

    // early state decision from iteration 2, K 1056: U 66, NW 9
    d = full_rate_desc(1056, 1'b0, 3, 1'b0, 0);
    d.esd_en = 1'b1;
    d.esd_start = 2;
    d.esd_threshold = 8'd20;
    r = decode_block(d, -2.0, 321, sent);
    // Half-iterations 5 and 6 read the words that 3 and 4 wrote
    sum_decided = 0;
    sum_gained = 0;
    sum_first = 0;
    foreach (r.trace.half[i]) begin
      sum_decided += r.trace.half[i].decided_total;
      sum_gained += r.trace.half[i].dstate_writes.sum();
      if (r.trace.half[i].h <= 4) sum_first += r.trace.half[i].dstate_writes.sum();
    end
    expect_true(sum_decided > 0 && sum_gained > sum_first && sum_first > 0, "decisions from iteration 2");
    expect_counts(r, '{1056 * 9, 3 * 1056, 1056 * 5, 1056 * 6, 1056 * 6 - sum_decided, 1056 * 6 - sum_decided,
                       sum_first, sum_gained, 4 * 8 * 10, 1056 * 6 + 36 * 7}, "K 1056 ESD from 2");

    // three walks write the LLR set three times
    d = make_desc(40, 0, 300, 192, 0, 1'b0, 16, 1, 1'b0, 0, 0, 0);
    d.sb_write = 1'b1;
    r = decode_block(d, NOISELESS, 0, sent);
    expect_true(r.status == STATUS_OK && r.access[ACC_LLR_WR] == 360, $sformatf("LLR writes %0d", r.access[ACC_LLR_WR]));

    // errors report zero
    d.iter_limit = 0;
    r = decode_block(d, NOISELESS, 0, sent);
    expect_true(r.status == STATUS_PARAM && r.access.sum() == 0 && r.dropped_max == 0, "parameter error counts zero");
    close_test("counters");
  endfunction

  // HARQ AND REPETITION
  // Null positions of the circular buffer from the matrix form of the
  // sub-block interleaver
  function automatic void null_map(int k, int f, input int perm[32], output bit is_null[]);
    int r;
    int nulls;
    int y;
    r = (k + 4 + 31) / 32;
    nulls = 32 * r - (k + 4);
    is_null = new[96 * r];
    for (int col = 0; col < 32; col++) begin
      for (int row = 0; row < r; row++) begin
        y = 32 * row + perm[col];
        is_null[col * r + row] = (y < nulls) || (y - nulls < f);
        is_null[32 * r + 2 * (col * r + row)] = (y < nulls) || (y - nulls < f);
      end
    end
    for (int m = 0; m < 32 * r; m++) begin
      y = (perm[m / r] + 32 * (m % r) + 1) % (32 * r);
      is_null[32 * r + 2 * m + 1] = (y < nulls);
    end
  endfunction

  // Non-null positions in walk order from k0, one walk
  function automatic void walk_order(int k, int f, int ncb, int k0, output int order[$]);
    bit is_null[];
    null_map(k, f, std_perm, is_null);
    order.delete();
    for (int j = 0; j < ncb; j++) if (!is_null[(k0 + j) % ncb]) order.push_back((k0 + j) % ncb);
  endfunction

  function automatic void test_harq();
    byte           llr[];
    byte           sb_in[];
    byte           sb[];
    int            d0[];
    int            d1[];
    int            d2[];
    int            order[$];
    bit            is_null[];
    byte           none[];
    int            expected[];
    desc_t         d;
    stn_job_result r;
    stn_job_result r2;
    bit            c[];
    byte           sent[];

    // K 40, Ncb 192, rv 0: R 2, k0 4, 132 non-null positions
    walk_order(40, 0, 192, 4, order);
    null_map(40, 0, std_perm, is_null);
    expect_true(order.size() == 132 && stn_rm_model::k0(40, 192, 0) == 4 && stn_rm_model::walks(40, 0, 300, 192, std_perm) == 3,
                "K 40 geometry");

    // three walks of 31, 127 and -128: saturation walk by walk leaves 0 where
    // the third walk reached and 31 beyond, whatever the old value was
    sb_in = new[192];
    foreach (sb_in[q]) sb_in[q] = is_null[q] ? 8'sd99 : (q % 4 == 0) ? -8'sd128 : (q % 4 == 1) ? 8'sd100 : (q % 4 == 2) ? 8'sd5 : -8'sd7;
    llr = new[300];
    foreach (llr[i]) llr[i] = (i < 132) ? 8'sd31 : (i < 264) ? 8'sd127 : -8'sd128;
    stn_rm_model::recover(40, 0, 300, 192, 0, std_perm, llr, sb_in, d0, d1, d2, sb);
    expected = new[192];
    foreach (order[i]) expected[order[i]] = (i < 36) ? 0 : 31;
    foreach (sb[q]) expect_true(sb[q] == expected[q], $sformatf("three walks, position %0d is %0d, expected %0d", q, sb[q], expected[q]));

    // first transmission of 20, 20 and -20 gives 11, not the unsaturated 20
    foreach (llr[i]) llr[i] = (i < 264) ? 8'sd20 : -8'sd20;
    stn_rm_model::recover(40, 0, 300, 192, 0, std_perm, llr, none, d0, d1, d2, sb);
    foreach (order[i]) expected[order[i]] = (i < 36) ? 11 : 31;
    foreach (sb[q]) expect_true(sb[q] == expected[q], $sformatf("first transmission, position %0d", q));

    // one walk of 100 bytes: the old value saturated on input, then combined,
    // and positions after the last byte keep the saturated old value
    foreach (llr[i]) llr[i] = 8'sd10;
    stn_rm_model::recover(40, 0, 100, 192, 0, std_perm, llr, sb_in, d0, d1, d2, sb);
    foreach (order[i]) begin
      expected[order[i]] = (order[i] % 4 == 0) ? -31 : (order[i] % 4 == 1) ? 31 : (order[i] % 4 == 2) ? 5 : -7;
      if (i < 100) expected[order[i]] = (expected[order[i]] + 10 > 31) ? 31 : expected[order[i]] + 10;
    end
    foreach (sb[q]) expect_true(sb[q] == expected[q], $sformatf("one walk, position %0d is %0d, expected %0d", q, sb[q], expected[q]));

    // rv 2 wraps at Ncb below KW
    walk_order(40, 0, 150, stn_rm_model::k0(40, 150, 2), order);
    foreach (llr[i]) llr[i] = 8'sd3;
    stn_rm_model::recover(40, 0, order.size() + 5, 150, 2, std_perm, llr, none, d0, d1, d2, sb);
    expected = new[150];
    foreach (order[i]) expected[order[i]] = (i < 5) ? 6 : 3;
    foreach (sb[q]) expect_true(sb[q] == expected[q], $sformatf("rv 2, position %0d", q));
    expect_true(stn_rm_model::k0(40, 150, 2) == 2 * (2 * 10 * 2 + 2), "k0 of rv 2");

    // a retransmission decodes and writes the combined buffer
    d = make_desc(1056, 16, 1500, stn_rm_model::kw(1056), 0, 1'b0, 16, 4, 1'b0, 0, 0, 0);
    d.sb_write = 1'b1;
    seeded_job(d, -1.0, 55, c, llr, 5);
    r = stn_job_model::run(d, std_perm, llr);
    d.harq = 1'b1;
    d.rv = 2;
    seeded_job(d, -1.0, 56, c, llr, 5);
    expect_true(stn_job_model::stream_used(d, STREAM_SB_RD), "HARQ reads the soft buffer");
    r2 = stn_job_model::run(d, std_perm, llr, r.sb_out);
    stn_rm_model::recover(1056, 16, 1500, int'(d.ncb), 2, std_perm, llr, r.sb_out, d0, d1, d2, sb);
    expect_true(r2.status == STATUS_OK && same_bytes(r2.sb_out, sb), $sformatf("retransmission: %s", r2.describe()));
    stn_turbo_model::pack(1056, 16, c, sent);
    expect_true(!same_bytes(r.decoded, sent) && same_bytes(r2.decoded, sent), $sformatf("retransmission decodes: %s, first %s", r2.describe(), r.describe()));
    d.harq = 1'b0;
    d.e = 6000;
    expect_true(stn_job_model::stream_used(d, STREAM_SB_RD), "repeated walks read the soft buffer back");
    d.e = 1500;
    expect_true(!stn_job_model::stream_used(d, STREAM_SB_RD), "one walk reads no soft buffer");
    close_test("harq");
  endfunction

  // ENCODE JOBS
  function automatic void test_encode();
    desc_t         d;
    stn_job_result r;
    stn_rng        rng;
    byte           info[];
    bit            c[];
    bit            z[2][];
    bit            tail_bits[2][6];
    int            streams[3][];
    bit            is_null[];
    int            order[$];
    int            state;
    int            u;
    int            a;
    int            kpi;
    int            nulls;
    int            col;
    int            bit_value;
    int            e_bits[];
    int            cases[4][6] = '{'{40, 0, 0, 192, 132, 3}, '{40, 8, 2, 192, 300, 1}, '{1056, 32, 3, 3000, 2000, 5},
                                   '{6144, 0, 1, 18528, 18444, 9}};
    int            k;
    int            f;

    // all-zero information gives all-zero bits, padded to whole bytes
    d = make_desc(40, 0, 13, 192, 0, 1'b0, 16, 1, 1'b0, 0, 0, 0);
    d.job_type = JOB_ENCODE;
    info = new[5];
    r = stn_job_model::run_encode(d, std_perm, info);
    expect_true(r.status == STATUS_OK && r.encoded.size() == 2 && r.encoded[0] == 0 && r.encoded[1] == 0, "zero block");
    expect_true(stn_param_check::check(d) == STATUS_PARAM, "encode job refused by the decode checks");

    foreach (cases[i]) begin
      k = cases[i][0];
      f = cases[i][1];
      d = make_desc(k, f, cases[i][4], cases[i][3], cases[i][2], 1'b0, 0, 0, 1'b0, 0, 0, 0);
      d.job_type = JOB_ENCODE;
      rng = new(cases[i][5]);
      info = new[(k - f + 7) / 8];
      foreach (info[n]) info[n] = byte'(rng.next32());
      r = stn_job_model::run_encode(d, std_perm, info);

      // encoder of the decoder note, trellis written again here
      c = new[k];
      for (int n = 0; n < k - f; n++) c[f + n] = info[n / 8][n % 8];
      for (int e = 0; e < 2; e++) begin
        z[e] = new[k];
        state = 0;
        for (int j = 0; j < k; j++) begin
          u = (e == 0) ? int'(c[j]) : int'(c[stn_qpp_table::pi(k, int'(d.f1), int'(d.f2), j)]);
          a = u ^ ((state >> 1) & 1) ^ (state & 1);
          z[e][j] = 1'(a ^ (state >> 2) ^ (state & 1));
          state = trellis_next(state, u);
        end
        for (int i2 = 0; i2 < 3; i2++) begin
          tail_bits[e][2 * i2] = 1'(((state >> 1) ^ state) & 1);
          tail_bits[e][2 * i2 + 1] = 1'(((state >> 2) ^ state) & 1);
          state = state >> 1;
        end
      end
      for (int s = 0; s < 3; s++) streams[s] = new[k + 4];
      for (int j = 0; j < k; j++) begin
        streams[0][j] = c[j];
        streams[1][j] = z[0][j];
        streams[2][j] = z[1][j];
      end
      // x_K z_K x_K+1 / z_K+1 x_K+2 z_K+2 and the same for the second encoder
      for (int e = 0; e < 2; e++) begin
        streams[0][k + 2 * e] = tail_bits[e][0];
        streams[1][k + 2 * e] = tail_bits[e][1];
        streams[2][k + 2 * e] = tail_bits[e][2];
        streams[0][k + 2 * e + 1] = tail_bits[e][3];
        streams[1][k + 2 * e + 1] = tail_bits[e][4];
        streams[2][k + 2 * e + 1] = tail_bits[e][5];
      end

      // circular buffer by the matrix form, then the walk with repetition
      null_map(k, f, std_perm, is_null);
      kpi = 32 * ((k + 4 + 31) / 32);
      nulls = kpi - (k + 4);
      walk_order(k, f, int'(d.ncb), stn_rm_model::k0(k, int'(d.ncb), int'(d.rv)), order);
      e_bits = new[int'(d.e)];
      foreach (e_bits[n]) begin
        int q;
        int m;
        int y;
        q = order[n % order.size()];
        if (q < kpi) begin
          y = std_perm[q / (kpi / 32)] + 32 * (q % (kpi / 32));
          bit_value = streams[0][y - nulls];
        end else begin
          m = (q - kpi) / 2;
          y = std_perm[m / (kpi / 32)] + 32 * (m % (kpi / 32));
          if ((q - kpi) % 2 == 0) bit_value = streams[1][y - nulls];
          else bit_value = streams[2][(y + 1) % kpi - nulls];
        end
        e_bits[n] = bit_value;
      end
      expect_true(r.status == STATUS_OK && r.encoded.size() == (int'(d.e) + 7) / 8, $sformatf("case %0d size", i));
      foreach (e_bits[n])
        expect_true(r.encoded[n / 8][n % 8] == e_bits[n][0], $sformatf("case %0d bit %0d", i, n));
      for (int n = int'(d.e); n < 8 * r.encoded.size(); n++) expect_true(r.encoded[n / 8][n % 8] == 0, "padding");
      if (int'(d.e) > order.size())
        for (int n = order.size(); n < int'(d.e); n++)
          expect_true(r.encoded[n / 8][n % 8] == r.encoded[(n - order.size()) / 8][(n - order.size()) % 8], "repetition");
      expect_true(r.access.sum() == 0 && !r.sb_invalid && !r.halt && r.half_iters == 0 && r.decoded.size() == 0,
                  "encode completion fields");
    end

    // checks of an encode job, other fields ignored
    d = make_desc(40, 0, 13, 192, 0, 1'b0, 0, 0, 1'b0, 0, 30, 0);
    d.job_type = JOB_ENCODE;
    d.sb_write = 1'b1;
    d.sb_out_addr = 3;
    expect_true(stn_job_model::encode_status(d, std_perm) == STATUS_OK, "ignored fields");
    d.e = 0;
    expect_true(stn_job_model::encode_status(d, std_perm) == STATUS_PARAM, "E 0");
    d.e = 32767;
    expect_true(stn_job_model::encode_status(d, std_perm) == STATUS_OK, "E 32767");
    d.ncb = 63;
    expect_true(stn_job_model::encode_status(d, std_perm) == STATUS_PARAM, "Ncb below KPI");
    d.ncb = 192;
    d.out_addr = 4;
    expect_true(stn_job_model::encode_status(d, std_perm) == STATUS_PARAM, "output address");
    d.out_addr = 0;
    d.f1 = 3;
    d.f2 = 2;
    r = stn_job_model::run_encode(d, std_perm, info);
    expect_true(r.status == STATUS_QPP && !r.sb_invalid && !r.halt && r.encoded.size() == 0, "QPP error");
    close_test("encode");
  endfunction

  // RADIX-4 MODE
  function automatic void decode_llr(desc_t d, input byte llr[], bit radix4, int segments, stn_decode_trace trace,
      output bit hard[], output int half_iters);
    byte          none[];
    byte          soft_buffer[];
    int           d0[];
    int           d1[];
    int           d2[];
    stop_reason_e stop;
    crc_result_e  crc;
    stn_rm_model::recover(int'(d.k), int'(d.f), int'(d.e), int'(d.ncb), int'(d.rv), std_perm, llr, none,
                          d0, d1, d2, soft_buffer);
    stn_turbo_model::decode(d, d0, d1, d2, hard, stop, crc, half_iters, trace, radix4, segments);
  endfunction

  function automatic bit same_ints(input int a[], input int b[]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit same_bits(input bit a[], input bit b[]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Half-iteration by half-iteration equality of two traces with detail
  function automatic bit same_traces(stn_decode_trace a, stn_decode_trace b);
    if (a.half.size() != b.half.size()) return 1'b0;
    foreach (a.half[i]) begin
      if (!same_ints(a.half[i].ext, b.half[i].ext) || !same_bits(a.half[i].hard, b.half[i].hard)
          || !same_bits(a.half[i].flag, b.half[i].flag) || a.half[i].changed_count != b.half[i].changed_count)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Without early state decision the radix-4 decode equals the radix-2 decode of two segments
  function automatic void test_r4_cross_check();
    desc_t           d;
    stn_decode_trace two;
    stn_decode_trace four;
    stn_decode_trace quarter;
    stn_job_result   r2;
    stn_job_result   r4;
    bit              c[];
    byte             llr[];
    bit              hard_two[];
    bit              hard_four[];
    int              half_two;
    int              half_four;
    int              nw;
    int              h;
    int              differs_from_four;
    byte             sent[];
    int              sizes[5] = '{40, 64, 512, 1056, 6144};
    real             points[5] = '{-1.0, -1.0, -3.0, -4.0, -4.3};
    differs_from_four = 0;
    foreach (sizes[i]) begin
      for (int mode = 0; mode < 2; mode++) begin
        for (int late = 0; late < 2; late++) begin
          d = full_rate_desc(sizes[i], mode == 1, 4, 1'b0, 0);
          if (late != 0) begin
            d.esd_en = 1'b1;
            d.esd_start = ITER_W'(5);
            d.esd_threshold = 8'd3;
          end
          seeded_job(d, points[i], 4000 + 10 * i + mode, c, llr);
          two = new();
          two.detail = 1'b1;
          four = new();
          four.detail = 1'b1;
          decode_llr(d, llr, 1'b0, 2, two, hard_two, half_two);
          decode_llr(d, llr, 1'b1, 2, four, hard_four, half_four);
          expect_true(half_two == half_four && same_bits(hard_two, hard_four) && same_traces(two, four),
                      $sformatf("K %0d mode %0d esd %0d: radix-4 differs from radix-2 with two segments",
                                sizes[i], mode, late));
          if (late == 0) begin
            quarter = new();
            quarter.detail = 1'b1;
            decode_llr(d, llr, 1'b0, 4, quarter, hard_two, half_two);
            if (!same_traces(quarter, four)) differs_from_four++;
          end
        end

        // counters with alpha stored once per step
        d = full_rate_desc(sizes[i], mode == 1, 3, 1'b0, 0);
        seeded_job(d, points[i], 4100 + 10 * i + mode, c, llr);
        r2 = stn_job_model::run(d, std_perm, llr);
        r4 = stn_job_model::run(d, std_perm, llr, '{}, 1'b1);
        h = r4.half_iters;
        nw = (sizes[i] / 2 + 31) / 32;
        expect_true(h == 6 && r4.access[ACC_METRIC_RD] == longint'(sizes[i] / 2 * h)
                    && r4.access[ACC_METRIC_WR] == longint'(sizes[i] / 2 * h)
                    && r4.access[ACC_BOUNDARY] == longint'(2 * (nw - 1) * (2 * h - 2))
                    && r4.access[ACC_DECIDED_RD] == 0 && r4.access[ACC_DECIDED_WR] == 0
                    && r4.access[ACC_LLR_RD] == r2.access[ACC_LLR_RD] && r4.access[ACC_HARD] == r2.access[ACC_HARD]
                    && r4.access[ACC_EXTR_RD] == r2.access[ACC_EXTR_RD],
                    $sformatf("K %0d mode %0d radix-4 counters: metric %0d boundary %0d", sizes[i], mode,
                              r4.access[ACC_METRIC_RD], r4.access[ACC_BOUNDARY]));
      end
    end
    // four segments must give other extrinsics somewhere, or the comparison above proves nothing
    expect_true(differs_from_four > 0, "radix-2 with four segments equals two segments in every job");

    // a noiseless block decodes by CRC within two half-iterations
    foreach (sizes[i]) begin
      d = full_rate_desc(sizes[i], 1'b0, 4, 1'b1, 0);
      transmit(d, NOISELESS, 1, c, llr);
      stn_turbo_model::pack(sizes[i], 0, c, sent);
      r4 = stn_job_model::run(d, std_perm, llr, '{}, 1'b1);
      expect_true(r4.stop == STOP_CRC && r4.half_iters <= 2 && same_bytes(r4.decoded, sent),
                  $sformatf("K %0d noiseless radix-4: %s", sizes[i], r4.describe()));
    end
    close_test("r4_cross_check");
  endfunction

  // Half-iterations of one radix-4 object on inputs at their limits, the
  // decoders alternating as in a job
  function automatic void r4_limit_passes(stn_siso_r4_model siso, stn_rng rng, int passes, int pattern);
    int  k;
    int  sys[];
    int  par[];
    int  apr[];
    bit  hard_prev[];
    bit  none[];
    int  tail[6];
    int  ext[];
    bit  hard[];
    bit  changed[];
    bit  flag[];
    k = siso.k;
    sys = new[k];
    par = new[k];
    apr = new[k];
    hard_prev = new[k];
    for (int pass = 0; pass < passes; pass++) begin
      for (int j = 0; j < k; j++) begin
        case (pattern)
          0: begin  // random signs
            sys[j] = (rng.next32() & 1) != 0 ? CH_MAX : -CH_MAX;
            par[j] = (rng.next32() & 1) != 0 ? CH_MAX : -CH_MAX;
            apr[j] = (rng.next32() & 1) != 0 ? EXT_MAX : -EXT_MAX;
          end
          1: begin  // systematic term at +88 or -88 in runs, parity random
            sys[j] = ((j / (1 + pass)) % 3 == 0) ? -CH_MAX : CH_MAX;
            apr[j] = (sys[j] > 0) ? EXT_MAX : -EXT_MAX;
            par[j] = (rng.next32() & 1) != 0 ? CH_MAX : -CH_MAX;
          end
          default: begin  // a-priori against the channel
            sys[j] = (rng.next32() & 1) != 0 ? CH_MAX : -CH_MAX;
            apr[j] = (sys[j] > 0) ? -EXT_MAX : EXT_MAX;
            par[j] = (j % 2 == 0) ? CH_MAX : -CH_MAX;
          end
        endcase
      end
      foreach (tail[i]) tail[i] = (rng.next32() & 1) != 0 ? CH_MAX : -CH_MAX;
      // the first pattern with decisions, so floors and implied vectors enter the odd stages
      siso.half_iteration_esd(pass % 2, pass == 0, pass < 2, pattern == 0, pattern == 0 && pass < 2, 10,
                              sys, par, apr, hard_prev, none, tail, ext, hard, changed, flag);
    end
  endfunction

  // Every compared difference of the recursions, checked by the model's own assertion
  function automatic void test_r4_metric_range();
    stn_siso_r4_model siso;
    stn_rng           rng;
    int               largest[2];
    int               lowest[2];
    int               sizes[3] = '{40, 512, 6144};
    rng = new(64'd4242);
    for (int mode = 0; mode < 2; mode++) begin
      stn_siso_r4_model::max_difference = 0;
      stn_siso_r4_model::min_odd_alpha = 0;
      foreach (sizes[i]) begin
        for (int pattern = 0; pattern < 3; pattern++) begin
          siso = new(sizes[i], mode == 1, mode ? 11 : 16);
          r4_limit_passes(siso, rng, (sizes[i] == 6144) ? 6 : 16, pattern);
        end
      end
      largest[mode] = stn_siso_r4_model::max_difference;
      lowest[mode] = stn_siso_r4_model::min_odd_alpha;
      // the decoder note bounds the recursions by 372 with F = 128, and alpha_{k+1} by -503
      expect_true(largest[mode] < 512 && largest[mode] <= 372,
                  $sformatf("mode %0d: largest compared difference %0d", mode, largest[mode]));
      expect_true(lowest[mode] >= -503, $sformatf("mode %0d: odd-stage alpha %0d", mode, lowest[mode]));
    end
    $display("  largest compared difference: log-MAP %0d, max-log %0d; lowest odd-stage alpha: %0d, %0d",
             largest[0], largest[1], lowest[0], lowest[1]);
    close_test("r4_metric_range");
  endfunction

  // Engine 0's start vector with the strongest inputs at stages 0 to 3, every
  // other input zero, so the largest difference arises at the segment start
  function automatic void test_r4_floor();
    stn_siso_r4_model siso;
    int               sys[];
    int               par[];
    int               apr[];
    bit               hard_prev[];
    bit               none[];
    int               tail[6];
    int               ext[];
    bit               hard[];
    bit               changed[];
    bit               flag[];
    int               largest;
    int               worst;
    worst = 0;
    for (int mode = 0; mode < 2; mode++) begin
      for (int combo = 0; combo < 256; combo++) begin
        siso = new(64, mode == 1, mode ? 11 : 16);
        sys = new[64];
        par = new[64];
        apr = new[64];
        hard_prev = new[64];
        tail = '{default: 0};
        for (int j = 0; j < 4; j++) begin
          sys[j] = combo[2 * j] ? -CH_MAX : CH_MAX;
          apr[j] = combo[2 * j] ? -EXT_MAX : EXT_MAX;
          par[j] = combo[2 * j + 1] ? -CH_MAX : CH_MAX;
        end
        stn_siso_r4_model::max_difference = 0;
        siso.half_iteration_esd(0, 1'b0, 1'b1, 1'b0, 1'b0, 0, sys, par, apr, hard_prev, none, tail,
                                ext, hard, changed, flag);
        largest = stn_siso_r4_model::max_difference;
        if (largest > worst) worst = largest;
        // F + 2D + 6 with F = 128 and D = 119
        expect_true(largest < 512 && largest <= 372,
                    $sformatf("mode %0d inputs %02h: compared difference %0d at engine 0's start", mode, combo, largest));
      end
    end
    $display("  largest compared difference at engine 0's start: %0d", worst);
    close_test("r4_floor");
  endfunction

  function automatic int r4_segment_w(int k);
    return k / 2;
  endfunction

  // Decisions at even stages tW + 2 to tW + W - 2 only, joined through the trellis
  function automatic void test_r4_decide_stages();
    desc_t           d;
    stn_decode_trace trace;
    bit              c[];
    byte             llr[];
    bit              hard[];
    byte             sent[];
    byte             decoded[];
    int              half_iters;
    int              k;
    int              w;
    int              t;
    int              local_index;
    int              ends[2][2];
    int              u[2];
    int              position;
    int              right;
    int              wrong;
    int              last;
    int              known[2][];
    int              now[];
    int              below;
    int              above;
    int              replayed;
    int              dec;
    int              j;
    bit [7:0]        set;
    stn_esd_event    event_record;
    int              states[4];
    int              interleaver[];
    int              sizes[2] = '{512, 40};
    real             points[2] = '{-1.0, 1.0};
    foreach (sizes[i]) begin
      k = sizes[i];
      w = r4_segment_w(k);
      interleaver = new[k];
      for (int j = 0; j < k; j++) interleaver[j] = stn_qpp_table::pi(k, stn_qpp_table::f1_for(k), stn_qpp_table::f2_for(k), j);
      ends = '{default: 0};
      right = 0;
      wrong = 0;
      for (int mode = 0; mode < 2; mode++) begin
        for (int thresh = 0; thresh < 2; thresh++) begin
          d = full_rate_desc(k, mode == 1, 3, 1'b0, 0);
          d.esd_en = 1'b1;
          d.esd_start = 1;
          d.esd_threshold = thresh ? 8'd40 : 8'd16;
          seeded_job(d, points[i], 5000 + 10 * i + 2 * mode + thresh, c, llr);
          trace = new();
          trace.detail = 1'b1;
          decode_llr(d, llr, 1'b1, 2, trace, hard, half_iters);
          stn_turbo_model::pack(k, 0, c, sent);
          stn_turbo_model::pack(k, 0, hard, decoded);
          expect_true(same_bytes(sent, decoded), $sformatf("K %0d mode %0d T %0d decoded", k, mode, d.esd_threshold));
          for (int dec = 0; dec < 2; dec++) begin
            for (int j = 0; j < k; j++) begin
              if (trace.decided[dec][j] < 0) continue;
              t = j / w;
              local_index = j - t * w;
              expect_true(local_index % 2 == 0 && local_index >= 2 && local_index <= w - 2,
                          $sformatf("K %0d decoder %0d decided stage %0d (engine %0d, local %0d)", k, dec + 1, j, t,
                                    local_index));
              if (local_index == 2) ends[t][0]++;
              if (local_index == w - 2) ends[t][1]++;
              if (j == 2)
                expect_true(stn_esd_model::forward_set(0, 2)[trace.decided[dec][j]],
                            $sformatf("K %0d stage 2 in state %0d", k, trace.decided[dec][j]));
              if (local_index + 2 <= w - 2 && trace.decided[dec][j + 2] >= 0) begin
                expect_true(stn_esd_model::forward_set(trace.decided[dec][j], 2)[trace.decided[dec][j + 2]],
                            $sformatf("K %0d decoder %0d stages %0d and %0d not joined", k, dec + 1, j, j + 2));
                // the pair bits in the words of the decoder's last pass
                u[0] = ((trace.decided[dec][j + 2] >> 1) ^ (trace.decided[dec][j] >> 1) ^ trace.decided[dec][j]) & 1;
                u[1] = ((trace.decided[dec][j + 2] >> 2) ^ (trace.decided[dec][j] >> 2)
                        ^ (trace.decided[dec][j] >> 1)) & 1;
                last = trace.half.size() - ((trace.half[trace.half.size() - 1].dec == dec) ? 1 : 2);
                for (int e = 0; e < 2; e++) begin
                  position = (dec == 0) ? j + e : interleaver[j + e];
                  expect_true(trace.half[last].flag[position] && int'(trace.half[last].hard[position]) == u[e],
                              $sformatf("K %0d decoder %0d stage %0d: decided bit %0d not in its word", k, dec + 1,
                                        j + e, u[e]));
                  if (u[e] == int'(c[position])) right++;
                  else wrong++;
                end
              end
            end
          end

          // the acceptance rule replayed from the decision records, with the
          // states of earlier passes rebuilt from the records alone
          for (int decoder = 0; decoder < 2; decoder++) begin
            known[decoder] = new[k];
            for (int stage = 0; stage < k; stage++) known[decoder][stage] = -1;
          end
          replayed = 0;
          foreach (trace.half[n]) begin
            dec = trace.half[n].dec;
            if (trace.half[n].first_decide) for (int stage = 0; stage < k; stage++) known[dec][stage] = -1;
            now = known[dec];
            foreach (trace.half[n].events[e]) begin
              event_record = trace.half[n].events[e];
              j = event_record.stage;
              local_index = j % w;
              expect_true(known[dec][j] < 0, $sformatf("K %0d h %0d stage %0d decided again", k, n + 1, j));
              below = (local_index >= 4) ? now[j - 2] : -1;
              above = (local_index + 2 <= w - 2) ? known[dec][j + 2] : -1;
              set = 8'hFF;
              if (below >= 0) set &= stn_esd_model::forward_set(below, 2);
              if (above >= 0) set &= stn_esd_model::backward_set(above, 2);
              if (j == 2) set &= stn_esd_model::forward_set(0, 2);
              expect_true(event_record.neighbour[0] == below && event_record.neighbour[3] == above
                          && event_record.possible == set && set[event_record.state]
                          && event_record.margin < -int'(d.esd_threshold),
                          $sformatf("K %0d h %0d stage %0d: state %0d, P %02h (replayed %02h), neighbours %0d %0d (%0d %0d), margin %0d",
                                    k, n + 1, j, event_record.state, event_record.possible, set,
                                    event_record.neighbour[0], event_record.neighbour[3], below, above,
                                    event_record.margin));
              now[j] = event_record.state;
              replayed++;
            end
            known[dec] = now;
          end
          for (int decoder = 0; decoder < 2; decoder++)
            expect_true(same_ints(known[decoder], trace.decided[decoder]),
                        $sformatf("K %0d decoder %0d: decided states differ from the replay", k, decoder + 1));
          expect_true(replayed > 0, $sformatf("K %0d: no decision replayed", k));

          // the memory words hold the decided states of the last pass of each decoder
          for (int dec = 0; dec < 2; dec++) begin
            for (int e = 0; e < 2; e++) begin
              for (int i = 0; i < (w + 7) / 8; i++) begin
                stn_esd_model::unpack_word(stn_siso_r4_model::memory[e][DSTATE_WORDS * dec + i], states);
                for (int n = 0; n < 4; n++) begin
                  local_index = 2 * (4 * i + n);
                  if (local_index < w && stn_siso_r4_model::used[e][DSTATE_WORDS * dec + i])
                    expect_true(states[n] == trace.decided[dec][e * w + local_index],
                                $sformatf("K %0d decoder %0d engine %0d entry %0d: %0d, decided %0d", k, dec + 1, e,
                                          4 * i + n, states[n], trace.decided[dec][e * w + local_index]));
                end
              end
            end
          end
        end
      end
      expect_true(ends[0][0] > 0 && ends[0][1] > 0 && ends[1][0] > 0 && ends[1][1] > 0,
                  $sformatf("K %0d: decisions at the segment ends %0d %0d %0d %0d", k, ends[0][0], ends[0][1],
                            ends[1][0], ends[1][1]));
      expect_true(right > 0, $sformatf("K %0d: no decided pair bit", k));
      $display("  K %0d: decisions at local stages 2 and W - 2 of engines 0 and 1: %0d %0d %0d %0d, pair bits %0d, %0d of them not those sent",
               k, ends[0][0], ends[0][1], ends[1][0], ends[1][1], right + wrong, wrong);
    end
    close_test("r4_decide_stages");
  endfunction

  // One half-iteration h of a radix-4 job on the given object, the extrinsic
  // memory in natural order
  function automatic void r4_pass(stn_siso_r4_model siso, desc_t d, int h, input int d0[], input int d1[],
      input int d2[], ref int x_ext[], ref bit x_hard[], ref bit x_flag[]);
    int k;
    int dec;
    int first_with;
    int position;
    int sys[];
    int par[];
    int apr[];
    bit hard_prev[];
    bit flag_prev[];
    int tail[6];
    int ext[];
    bit hard[];
    bit changed[];
    bit flag[];
    k = int'(d.k);
    dec = (h % 2 == 1) ? 0 : 1;
    first_with = 2 * int'(d.esd_start) - 1;
    sys = new[k];
    par = new[k];
    apr = new[k];
    hard_prev = new[k];
    flag_prev = new[k];
    for (int j = 0; j < k; j++) begin
      position = (dec == 0) ? j : stn_qpp_table::pi(k, int'(d.f1), int'(d.f2), j);
      sys[j] = d0[position];
      par[j] = (dec == 0) ? d1[j] : d2[j];
      apr[j] = x_ext[position];
      hard_prev[j] = x_hard[position];
      flag_prev[j] = x_flag[position];
    end
    tail = '{d0[k + 2 * dec], d1[k + 2 * dec], d2[k + 2 * dec], d0[k + 2 * dec + 1], d1[k + 2 * dec + 1],
             d2[k + 2 * dec + 1]};
    siso.half_iteration_esd(dec, h == 1, h <= 2, d.esd_en && h >= first_with,
                            d.esd_en && (h == first_with || h == first_with + 1), int'(d.esd_threshold),
                            sys, par, apr, hard_prev, flag_prev, tail, ext, hard, changed, flag);
    for (int j = 0; j < k; j++) begin
      position = (dec == 0) ? j : stn_qpp_table::pi(k, int'(d.f1), int'(d.f2), j);
      x_ext[position] = ext[j];
      x_hard[position] = hard[j];
      x_flag[position] = flag[j];
    end
  endfunction

  // Six half-iterations of a job with decisions from the first. With poke set,
  // the words that the job must never read are filled with decided entries
  // before half-iteration 3. The extrinsic words of every pass are appended.
  function automatic void r4_poked_job(desc_t d, input byte llr[], bit poke, stn_rng rng, output int trail[]);
    stn_siso_r4_model siso;
    byte              none[];
    byte              soft_buffer[];
    int               d0[];
    int               d1[];
    int               d2[];
    int               x_ext[];
    bit               x_hard[];
    bit               x_flag[];
    int               k;
    int               w;
    int               words;
    int               address;
    int               local_index;
    int               collected[$];
    k = int'(d.k);
    w = k / 2;
    words = (w + 7) / 8;
    stn_rm_model::recover(k, 0, int'(d.e), int'(d.ncb), 0, std_perm, llr, none, d0, d1, d2, soft_buffer);
    x_ext = new[k];
    x_hard = new[k];
    x_flag = new[k];
    stn_siso_r4_model::reset_memory();
    siso = new(k, d.mode == MODE_MAX_LOG, int'(d.ext_scale));
    for (int h = 1; h <= 6; h++) begin
      if (h == 3 && poke) begin
        for (int e = 0; e < 2; e++) begin
          for (int dec = 0; dec < 2; dec++) begin
            for (int i = 0; i < DSTATE_WORDS; i++) begin
              address = DSTATE_WORDS * dec + i;
              if (i >= words) begin
                stn_siso_r4_model::memory[e][address] = 16'(rng.next32()) | 16'h8888;
                stn_siso_r4_model::used[e][address] = 1'b1;
              end else if (stn_siso_r4_model::used[e][address]) begin
                for (int n = 0; n < 4; n++) begin
                  local_index = 2 * (4 * i + n);
                  if (local_index < 2 || local_index > w - 2)
                    stn_siso_r4_model::memory[e][address][4 * n +: 4] = 4'h8 | 4'(rng.next32());
                end
              end
            end
          end
        end
      end
      r4_pass(siso, d, h, d0, d1, d2, x_ext, x_hard, x_flag);
      foreach (x_ext[j]) collected.push_back(x_ext[j] * 4 + 2 * int'(x_hard[j]) + int'(x_flag[j]));
    end
    trail = collected;
  endfunction

  // Nothing that an earlier job left in the decided-state memory is read
  function automatic void test_r4_read_ahead();
    desc_t           big;
    desc_t           d;
    stn_decode_trace trace;
    stn_decode_trace clean;
    stn_rng          rng;
    bit              c[];
    byte             llr[];
    byte             big_llr[];
    bit              hard[];
    bit              hard_clean[];
    int              half_iters;
    int              half_clean;
    int              words;
    int              index;
    int              trail[];
    int              trail_poked[];
    int              sizes[2] = '{64, 40};
    rng = new(64'd5151);
    big = full_rate_desc(6144, 1'b0, 2, 1'b0, 0);
    big.esd_en = 1'b1;
    big.esd_start = 1;
    big.esd_threshold = 8'd30;
    seeded_job(big, -1.0, 5200, c, big_llr);
    foreach (sizes[i]) begin
      words = (sizes[i] / 2 + 7) / 8;

      // a large job, then the small one
      stn_siso_r4_model::reset_memory();
      trace = new();
      decode_llr(big, big_llr, 1'b1, 2, trace, hard, half_iters);
      expect_true(trace.half[3].decided_total > 6144 / 8,
                  $sformatf("K = 6,144 decided %0d stages", trace.half[3].decided_total));
      d = full_rate_desc(sizes[i], 1'b0, 3, 1'b0, 0);
      d.esd_en = 1'b1;
      d.esd_start = 1;
      d.esd_threshold = 8'd16;
      seeded_job(d, 1.0, 5300 + i, c, llr);
      stn_siso_r4_model::read_log.delete();
      stn_siso_r4_model::log_reads = 1'b1;
      trace = new();
      trace.detail = 1'b1;
      decode_llr(d, llr, 1'b1, 2, trace, hard, half_iters);
      stn_siso_r4_model::log_reads = 1'b0;
      expect_true(stn_siso_r4_model::read_log.size() > 0, $sformatf("K %0d reads no word", sizes[i]));
      foreach (stn_siso_r4_model::read_log[n]) begin
        index = (stn_siso_r4_model::read_log[n] % 1024) % DSTATE_WORDS;
        expect_true(index < words, $sformatf("K %0d after K = 6,144 reads word %0d of engine %0d", sizes[i], index,
                                             stn_siso_r4_model::read_log[n] / 1024));
      end

      // the same job after reset
      stn_siso_r4_model::reset_memory();
      clean = new();
      clean.detail = 1'b1;
      decode_llr(d, llr, 1'b1, 2, clean, hard_clean, half_clean);
      expect_true(half_iters == half_clean && same_bits(hard, hard_clean) && same_traces(trace, clean),
                  $sformatf("K %0d after K = 6,144 differs from the job after reset", sizes[i]));

      // words beyond ceil(W / 8), and entries outside the decision stages, hold decisions
      stn_siso_r4_model::read_log.delete();
      stn_siso_r4_model::log_reads = 1'b1;
      r4_poked_job(d, llr, 1'b1, rng, trail_poked);
      stn_siso_r4_model::log_reads = 1'b0;
      foreach (stn_siso_r4_model::read_log[n]) begin
        index = (stn_siso_r4_model::read_log[n] % 1024) % DSTATE_WORDS;
        expect_true(index < words, $sformatf("K %0d reads poked word %0d", sizes[i], index));
      end
      r4_poked_job(d, llr, 1'b0, rng, trail);
      expect_true(same_ints(trail, trail_poked), $sformatf("K %0d: poked words or entries change the decode", sizes[i]));
    end
    close_test("r4_read_ahead");
  endfunction

  // Start iteration 3: each decoder clears its used flags in its own first pass with decisions
  function automatic void test_r4_clear_start();
    desc_t           earlier;
    desc_t           d;
    stn_decode_trace trace;
    stn_decode_trace clean;
    stn_rng          rng;
    bit              c[];
    byte             llr[];
    byte             earlier_llr[];
    bit              hard[];
    bit              hard_clean[];
    int              half_iters;
    int              half_clean;
    rng = new(64'd6161);
    earlier = full_rate_desc(512, 1'b0, 3, 1'b0, 0);
    earlier.esd_en = 1'b1;
    earlier.esd_start = 1;
    earlier.esd_threshold = 8'd16;
    seeded_job(earlier, -1.0, 6200, c, earlier_llr);
    d = full_rate_desc(512, 1'b0, 5, 1'b0, 0);
    d.esd_en = 1'b1;
    d.esd_start = 3;
    d.esd_threshold = 8'd24;
    seeded_job(d, -1.5, 6300, c, llr);

    for (int junk = 0; junk < 2; junk++) begin
      stn_siso_r4_model::reset_memory();
      trace = new();
      decode_llr(earlier, earlier_llr, 1'b1, 2, trace, hard, half_iters);
      expect_true(trace.half[4].decided_total > 512 / 8, "the earlier job decides");
      if (junk != 0) stn_siso_r4_model::fill_memory(rng);
      trace = new();
      trace.detail = 1'b1;
      decode_llr(d, llr, 1'b1, 2, trace, hard, half_iters);
      expect_true(half_iters == 10, $sformatf("%0d half-iterations", half_iters));
      for (int h = 1; h <= 4; h++) begin
        expect_true(!trace.half[h - 1].esd_active && trace.half[h - 1].dstate_reads[0] == 0
                    && trace.half[h - 1].dstate_writes[0] == 0, $sformatf("h %0d touches the memory", h));
      end
      for (int h = 5; h <= 6; h++) begin
        expect_true(trace.half[h - 1].esd_active && trace.half[h - 1].decided_new > 0,
                    $sformatf("h %0d decides nothing", h));
        for (int t = 0; t < 2; t++)
          expect_true(trace.half[h - 1].dstate_reads[t] == 0,
                      $sformatf("junk %0d: h %0d engine %0d reads %0d words in its first pass with decisions", junk,
                                h, t, trace.half[h - 1].dstate_reads[t]));
      end
      for (int t = 0; t < 2; t++)
        expect_true(trace.half[6].dstate_reads[t] == trace.half[4].dstate_writes[t],
                    $sformatf("h 7 engine %0d reads %0d words, h 5 wrote %0d", t, trace.half[6].dstate_reads[t],
                              trace.half[4].dstate_writes[t]));

      stn_siso_r4_model::reset_memory();
      clean = new();
      clean.detail = 1'b1;
      decode_llr(d, llr, 1'b1, 2, clean, hard_clean, half_clean);
      expect_true(half_iters == half_clean && same_bits(hard, hard_clean) && same_traces(trace, clean),
                  $sformatf("junk %0d: the job differs from the job after reset", junk));
    end
    close_test("r4_clear_start");
  endfunction

  // +MODEL_TEST=<prefix> runs the cases whose names start with it
  string only = "";

  function automatic bit wanted(string name);
    return only.len() == 0 || (name.len() >= only.len() && name.substr(0, only.len() - 1) == only);
  endfunction

  initial begin
    void'($value$plusargs("MODEL_TEST=%s", only));
    if (wanted("crc_catalogue")) test_crc_catalogue();
    if (wanted("crc_block")) test_crc_block();
    if (wanted("qpp_table")) test_qpp_table();
    if (wanted("qpp_rule")) test_qpp_rule();
    if (wanted("param_checks")) test_param_checks();
    if (wanted("error_results")) test_error_results();
    if (wanted("interleaver_matrix")) test_interleaver_matrix();
    if (wanted("round_trip")) test_round_trip();
    if (wanted("combining")) test_combining();
    if (wanted("termination")) test_termination();
    if (wanted("siso_exact")) test_siso_exact();
    if (wanted("siso_high_snr")) test_siso_high_snr();
    if (wanted("output_format")) test_output_format();
    if (wanted("job_plumbing")) test_job_plumbing();
    if (wanted("decode_noiseless")) test_decode_noiseless();
    if (wanted("decode_noisy")) test_decode_noisy();
    if (wanted("decode_punctured")) test_decode_punctured();
    if (wanted("stop_rules")) test_stop_rules();
    if (wanted("esd_pieces")) test_esd_pieces();
    if (wanted("esd_off_identical")) test_esd_off_identical();
    if (wanted("esd_strong")) test_esd_strong();
    if (wanted("esd_precedence")) test_esd_precedence();
    if (wanted("esd_disagree")) test_esd_disagree();
    if (wanted("esd_first")) test_esd_first();
    if (wanted("esd_start_state")) test_esd_start_state();
    if (wanted("counters")) test_counters();
    if (wanted("harq")) test_harq();
    if (wanted("encode")) test_encode();
    if (wanted("r4_cross_check")) test_r4_cross_check();
    if (wanted("r4_metric_range")) test_r4_metric_range();
    if (wanted("r4_floor")) test_r4_floor();
    if (wanted("r4_decide_stages")) test_r4_decide_stages();
    if (wanted("r4_read_ahead")) test_r4_read_ahead();
    if (wanted("r4_clear_start")) test_r4_clear_start();
    if (tests_passed + tests_failed == 0) $fatal(1, "no case matches %s", only);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end
endmodule
