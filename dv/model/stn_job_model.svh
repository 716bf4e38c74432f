// JOB RESULT
class stn_job_result;
  status_e      status;
  stop_reason_e stop;
  crc_result_e  crc;
  int           half_iters;
  bit           sb_invalid;
  bit           halt;
  byte          decoded[];  // ceil((K - F) / 8) bytes, empty on error
  byte          sb_out[];  // Ncb bytes when the job writes the soft buffer and succeeds
  byte          encoded[];  // ceil(E / 8) bytes of an encode job
  longint unsigned access[ACC_COUNTERS];  // counter 10 as zero, see dropped_max
  longint unsigned dropped_max;  // bound of counter 10 (DROPPED)
  stn_decode_trace trace;  // half-iteration records of a decode

  function new();
    status = STATUS_OK;
    stop = STOP_NONE;
    crc = CRC_NOT_CHECKED;
    half_iters = 0;
    sb_invalid = 1'b0;
    halt = 1'b0;
    dropped_max = 0;
    foreach (access[m]) access[m] = 0;
  endfunction

  function string describe();
    return $sformatf("status %s stop %s crc %s half_iters %0d sb_invalid %0d halt %0d decoded %0d bytes sb_out %0d bytes",
                     status.name(), stop.name(), crc.name(), half_iters, sb_invalid, halt,
                     decoded.size(), sb_out.size());
  endfunction

  // First counter that disagrees with the observed completion words, "" when all agree
  function string compare_access(input longint unsigned observed[ACC_COUNTERS]);
    acc_counter_e name;
    for (int m = 0; m < ACC_COUNTERS; m++) begin
      name = acc_counter_e'(m);
      if (m == int'(ACC_DROPPED)) begin
        if (observed[m] > dropped_max)
          return $sformatf("%s %0d, expected at most %0d", name.name(), observed[m], dropped_max);
      end else if (observed[m] != access[m]) begin
        return $sformatf("%s %0d, expected %0d", name.name(), observed[m], access[m]);
      end
    end
    return "";
  endfunction

  // First difference of an observed result from this expected one, "" when they agree
  function string compare(stn_job_result observed);
    if (observed == null) return "no result";
    if (observed.status != status) return $sformatf("status %s, expected %s", observed.status.name(), status.name());
    if (observed.stop != stop) return $sformatf("stop %s, expected %s", observed.stop.name(), stop.name());
    if (observed.crc != crc) return $sformatf("crc %s, expected %s", observed.crc.name(), crc.name());
    if (observed.half_iters != half_iters)
      return $sformatf("half_iters %0d, expected %0d", observed.half_iters, half_iters);
    if (observed.sb_invalid != sb_invalid) return $sformatf("sb_invalid %0d, expected %0d", observed.sb_invalid, sb_invalid);
    if (observed.halt != halt) return $sformatf("halt %0d, expected %0d", observed.halt, halt);
    if (observed.decoded.size() != decoded.size())
      return $sformatf("%0d decoded bytes, expected %0d", observed.decoded.size(), decoded.size());
    foreach (decoded[i]) begin
      if (observed.decoded[i] != decoded[i])
        return $sformatf("decoded byte %0d is 0x%02h, expected 0x%02h", i, observed.decoded[i], decoded[i]);
    end
    if (observed.sb_out.size() != sb_out.size())
      return $sformatf("%0d soft-buffer bytes, expected %0d", observed.sb_out.size(), sb_out.size());
    foreach (sb_out[i]) begin
      if (observed.sb_out[i] != sb_out[i])
        return $sformatf("soft-buffer byte %0d is %0d, expected %0d", i, observed.sb_out[i], sb_out[i]);
    end
    if (observed.encoded.size() != encoded.size())
      return $sformatf("%0d encoded bytes, expected %0d", observed.encoded.size(), encoded.size());
    foreach (encoded[i]) begin
      if (observed.encoded[i] != encoded[i])
        return $sformatf("encoded byte %0d is 0x%02h, expected 0x%02h", i, observed.encoded[i], encoded[i]);
    end
    return compare_access(observed.access);
  endfunction
endclass

// PARAMETER CHECKS
class stn_param_check;
  // First rule the descriptor breaks, "" when it passes
  static function string violation(desc_t d);
    int k;
    int f;
    k = int'(d.k);
    f = int'(d.f);
    if (d.job_type == JOB_ENCODE) return "encode job";
    if (d.esd_en && d.esd_start == 0) return "early state decision from iteration 0";
    if (!stn_qpp_table::has_k(k)) return "K not in the LTE table";
    if (f >= k) return "F not below K";
    if (d.f1 < 1 || int'(d.f1) > k - 1) return "f1 out of range";
    if (int'(d.f2) > k - 1) return "f2 out of range";
    if (d.iter_limit < 1 || int'(d.iter_limit) > ITER_MAX) return "iteration limit out of range";
    if (int'(d.crc_len) > CRC_MAX) return "CRC length above 24";
    if (d.ext_scale < 1 || d.ext_scale > 16) return "extrinsic scale out of range";
    if (int'(d.ncb) < stn_rm_model::kpi(k) || int'(d.ncb) > stn_rm_model::kw(k)) return "Ncb out of range";
    if (d.e == 0) return "E of 0";
    if (!d.sb_write && int'(d.e) > stn_rm_model::max_e(k, f, int'(d.ncb))) return "E needs a second walk without SB_WRITE";
    if (d.llr_addr[2:0] != 0) return "LLR address not aligned";
    if (d.out_addr[2:0] != 0) return "output address not aligned";
    if (d.sb_write && d.sb_out_addr[2:0] != 0) return "soft-buffer output address not aligned";
    if (d.harq && d.sb_in_addr[2:0] != 0) return "soft-buffer input address not aligned";
    return "";
  endfunction

  // Checks of an encode job, whose other fields are ignored
  static function string encode_violation(desc_t d);
    int k;
    k = int'(d.k);
    if (!stn_qpp_table::has_k(k)) return "K not in the LTE table";
    if (int'(d.f) >= k) return "F not below K";
    if (d.f1 < 1 || int'(d.f1) > k - 1) return "f1 out of range";
    if (int'(d.f2) > k - 1) return "f2 out of range";
    if (d.e == 0) return "E of 0";
    if (int'(d.ncb) < stn_rm_model::kpi(k) || int'(d.ncb) > stn_rm_model::kw(k)) return "Ncb out of range";
    if (d.llr_addr[2:0] != 0) return "LLR address not aligned";
    if (d.out_addr[2:0] != 0) return "output address not aligned";
    return "";
  endfunction

  // The firmware's column table must be a permutation of 0..31
  static function bit perm_valid(input int perm[32]);
    bit [31:0] seen;
    seen = '0;
    foreach (perm[i]) begin
      if (perm[i] < 0 || perm[i] > 31) return 1'b0;
      seen[perm[i]] = 1'b1;
    end
    return &seen;
  endfunction

  static function status_e check(desc_t d);
    if (violation(d) != "") return STATUS_PARAM;
    if (!stn_qpp_table::is_permutation(int'(d.k), int'(d.f1), int'(d.f2))) return STATUS_QPP;
    return STATUS_OK;
  endfunction
endclass

// ACCESS COUNTERS
class stn_access_model;
  // Hard-decision words that hold positions F to K - 1
  static function int sweep_words(int k, int f);
    int w;
    int nw;
    w = k / 4;
    nw = (w + WIN_LEN - 1) / WIN_LEN;
    return (4 - f / w) * nw - (f % w) / 32;
  endfunction

  // Accesses of half-iteration h by class, without its CRC sweep. With radix-4 steps
  // decided counts even stages, and the two engines store alpha once per step.
  static function void half_iteration(desc_t d, int h, int decided, int words_read, int words_gained,
      bit sweep, ref longint unsigned access[ACC_COUNTERS], input bit radix4 = 1'b0);
    longint k;
    longint nw;
    longint engines;
    int start;
    k = longint'(d.k);
    engines = radix4 ? 2 : 4;
    nw = (k / engines + 31) / 32;
    start = (d.esd_en && d.esd_start != 0) ? int'(d.esd_start) : 0;
    access[ACC_LLR_RD] += (h % 2 == 1) ? k : 2 * k;
    access[ACC_EXTR_RD] += (h == 1) ? 0 : k;
    access[ACC_EXTR_WR] += k;
    access[ACC_METRIC_RD] += (radix4 ? k / 2 : k) - longint'(decided);
    access[ACC_METRIC_WR] += (radix4 ? k / 2 : k) - longint'(decided);
    if (start != 0 && h >= 2 * start + 1) access[ACC_DECIDED_RD] += longint'(words_read);
    if (start != 0 && h >= 2 * start - 1) access[ACC_DECIDED_WR] += longint'(words_gained);
    access[ACC_BOUNDARY] += engines * (nw - 1);
    if (h >= 3) access[ACC_BOUNDARY] += engines * (nw - 1);
    access[ACC_HARD] += k;
    if (sweep && d.crc_len != 0) access[ACC_HARD] += longint'(sweep_words(int'(k), int'(d.f)));
  endfunction

  // Counters 0 to 9 and the bound of counter 10 of a decoded job
  static function void predict(desc_t d, int walk_count, stn_decode_trace trace, stn_job_result result,
      bit radix4 = 1'b0);
    longint unsigned dropped[ACC_COUNTERS];
    stn_half_record  record;
    int              decided;
    int              read;
    int              gained;
    int              h_last;
    int              u;
    foreach (result.access[m]) result.access[m] = 0;
    result.access[ACC_LLR_WR] = 3 * longint'(d.k) * walk_count;
    foreach (trace.half[i]) begin
      record = trace.half[i];
      decided = 0;
      read = 0;
      gained = 0;
      decided = radix4 ? int'(d.k) / 2 : int'(d.k);
      for (int t = 0; t < 4; t++) begin
        decided -= record.metric_stages[t];
        read += record.dstate_reads[t];
        gained += record.dstate_writes[t];
      end
      half_iteration(d, record.h, decided, read, gained, 1'b1, result.access, radix4);
    end
    result.access[ACC_HARD] += longint'(sweep_words(int'(d.k), int'(d.f)));

    // a CRC stop can drop a started half-iteration H + 1
    result.dropped_max = 0;
    h_last = trace.half.size();
    if (result.stop == STOP_CRC && h_last < 2 * int'(d.iter_limit) && !trace.sign_holds) begin
      foreach (dropped[m]) dropped[m] = 0;
      if (radix4) begin
        u = (int'(d.k) / 2 + 2 * DSTATE_PER_WORD - 1) / (2 * DSTATE_PER_WORD);
        half_iteration(d, h_last + 1, 0, 2 * u, 2 * u, 1'b0, dropped, 1'b1);
      end else begin
        u = (int'(d.k) / 4 + DSTATE_PER_WORD - 1) / DSTATE_PER_WORD;
        half_iteration(d, h_last + 1, 0, 4 * u, 4 * u, 1'b0, dropped);
      end
      foreach (dropped[m]) result.dropped_max += dropped[m];
    end
  endfunction
endclass

// WHOLE JOB
class stn_job_model;
  // Result of a job from its descriptor, the column table and the bytes at
  // LLR_ADDR. A HARQ job also needs the Ncb bytes at SB_IN.
  static function stn_job_result run(desc_t d, input int perm[32], input byte llr[], input byte sb_in[] = '{},
      input bit radix4 = 1'b0);
    stn_job_result result;
    status_e       status;
    byte           first_transmission[];
    byte           soft_buffer[];
    int            d0[];
    int            d1[];
    int            d2[];
    bit            hard[];

    status = stn_param_check::check(d);
    if (status != STATUS_PARAM && !stn_param_check::perm_valid(perm)) status = STATUS_PARAM;
    if (status != STATUS_OK) return failed(d, status);
    if (d.harq && sb_in.size() < int'(d.ncb))
      $fatal(1, "stn_job_model: a HARQ job needs Ncb = %0d soft-buffer bytes, %0d given", d.ncb, sb_in.size());

    result = new();
    result.trace = new();
    if (d.harq)
      stn_rm_model::recover(int'(d.k), int'(d.f), int'(d.e), int'(d.ncb), int'(d.rv), perm, llr, sb_in,
                            d0, d1, d2, soft_buffer);
    else
      stn_rm_model::recover(int'(d.k), int'(d.f), int'(d.e), int'(d.ncb), int'(d.rv), perm, llr,
                            first_transmission, d0, d1, d2, soft_buffer);
    stn_turbo_model::decode(d, d0, d1, d2, hard, result.stop, result.crc, result.half_iters, result.trace, radix4);
    stn_turbo_model::pack(int'(d.k), int'(d.f), hard, result.decoded);
    if (d.sb_write) result.sb_out = soft_buffer;
    stn_access_model::predict(d, stn_rm_model::walks(int'(d.k), int'(d.f), int'(d.e), int'(d.ncb), perm),
                              result.trace, result, radix4);
    return result;
  endfunction

  // Result of an encode job from the information bytes at LLR_ADDR
  static function stn_job_result run_encode(desc_t d, input int perm[32], input byte info[]);
    stn_job_result result;
    status_e       status;
    int            k;
    int            f;
    bit            c[];
    int            d0[];
    int            d1[];
    int            d2[];
    bit            e_bits[];

    status = encode_status(d, perm);
    if (status != STATUS_OK) return failed(d, status);
    k = int'(d.k);
    f = int'(d.f);
    if (info.size() < (k - f + 7) / 8)
      $fatal(1, "stn_job_model: %0d information bytes given, K - F = %0d bits", info.size(), k - f);

    result = new();
    c = new[k];
    for (int n = 0; n < k - f; n++) c[f + n] = info[n / 8][n % 8];
    stn_channel::encode(k, f, int'(d.f1), int'(d.f2), c, d0, d1, d2);
    stn_channel::rate_match(k, f, int'(d.e), int'(d.ncb), int'(d.rv), perm, d0, d1, d2, e_bits);
    result.encoded = new[(int'(d.e) + 7) / 8];
    foreach (e_bits[n]) if (e_bits[n]) result.encoded[n / 8][n % 8] = 1'b1;
    return result;
  endfunction

  static function status_e encode_status(desc_t d, input int perm[32]);
    if (stn_param_check::encode_violation(d) != "" || !stn_param_check::perm_valid(perm)) return STATUS_PARAM;
    if (!stn_qpp_table::is_permutation(int'(d.k), int'(d.f1), int'(d.f2))) return STATUS_QPP;
    return STATUS_OK;
  endfunction

  // A stream a job that passes its checks moves data on
  static function bit stream_used(desc_t d, stream_e s);
    if (stn_param_check::check(d) != STATUS_OK) return 1'b0;
    case (s)
      STREAM_LLR_RD: return 1'b1;
      STREAM_SB_RD:  return d.harq || (d.sb_write && int'(d.e) > stn_rm_model::max_e(int'(d.k), int'(d.f), int'(d.ncb)));
      STREAM_SB_WR:  return d.sb_write;
      STREAM_DEC_WR: return 1'b1;
      default:       return 1'b0;
    endcase
  endfunction

  // A job that fails its checks never reaches the bus, so its result stands.
  // An error on a stream the job does not use cannot be injected and gives null.
  static function stn_job_result axi_error(desc_t d, stream_e s);
    status_e status;
    status = stn_param_check::check(d);
    if (status != STATUS_OK) return failed(d, status);
    if (!stream_used(d, s)) return null;
    return failed(d, status_e'(8'h10 + 8'(s)));
  endfunction

  static function stn_job_result failed(desc_t d, status_e status);
    stn_job_result result;
    bit            damaged;
    result = new();
    result.status = status;
    damaged = d.job_type == JOB_DECODE && d.sb_write
              && (status inside {STATUS_PARAM, STATUS_QPP, STATUS_AXI_LLR_RD, STATUS_AXI_SB_RD, STATUS_AXI_SB_WR});
    result.sb_invalid = damaged;
    result.halt = damaged;
    return result;
  endfunction
endclass
