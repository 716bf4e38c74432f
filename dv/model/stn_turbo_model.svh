// RECORD OF ONE HALF-ITERATION
class stn_half_record;
  int h;
  int dec;  // 0 for decoder 1
  bit esd_active;  // decisions were made
  bit first_decide;  // first half-iteration with decisions of this decoder
  int decided_new;  // stages accepted in this half-iteration
  int decided_total;  // stages of the decoder decided after it
  int metric_stages[4];  // stages whose alpha was written and read, per engine
  int dstate_reads[4];  // decided-state words read, per engine
  int dstate_writes[4];  // decided-state words written, per engine
  bit last_decided[4];  // last stage of the segment decided after it, per engine
  bit last_accepted[4];  // of them, accepted in it
  int decided_bits;  // words written with the decoder's own decided bit
  int flagged_kept;  // flagged words read and passed on
  int flagged_words;  // flagged words in the extrinsic memory after it
  int changed_count;  // changed flags set
  bit crc_pass;
  // kept only when the trace asks for detail
  bit hard[];  // hard decisions after it, natural order
  bit flag[];  // decided flags after it, natural order
  int ext[];  // extrinsic memory after it, natural order
  stn_esd_event events[$];  // decisions accepted in it

  function string describe();
    return $sformatf("h %0d dec %0d esd %0d new %0d total %0d metric %0d/%0d/%0d/%0d dstate rd %0d wr %0d bits %0d kept %0d flagged %0d changed %0d",
                     h, dec + 1, esd_active, decided_new, decided_total, metric_stages[0], metric_stages[1],
                     metric_stages[2], metric_stages[3], dstate_reads[0], dstate_writes[0], decided_bits,
                     flagged_kept, flagged_words, changed_count);
  endfunction
endclass

// RECORD OF A DECODE, one entry per half-iteration run
class stn_decode_trace;
  stn_half_record half[$];
  bit             x_flag[];  // decided flags of the extrinsic memory at the end
  bit             sign_holds;  // the sign-stability rule holds after the last half-iteration
  int             decided[2][];  // decided states of both decoders at the end, stage order
  bit             detail;  // keep the hard decisions, flags and decisions of every half-iteration
endclass

// TURBO DECODER LOOP
class stn_turbo_model;
  // Diagnostic only: early state decision without the decided-bit exchange
  static bit no_exchange = 1'b0;

  // Half-iterations until a stop rule holds, decisions of the last one in natural order.
  // A trace, when given, receives one record per half-iteration. radix4 selects the
  // two radix-4 engines, and segments sets the radix-2 engines (two only for the
  // radix-4 cross-check).
  static function void decode(desc_t d, input int d0[], input int d1[], input int d2[],
      output bit hard[], output stop_reason_e stop, output crc_result_e crc, output int half_iters,
      input stn_decode_trace trace = null, input bit radix4 = 1'b0, input int segments = 4);
    stn_siso_r4_model siso_r4;
    stn_siso_model siso;
    bit            max_log;
    int            k;
    int            f;
    int            limit;
    int            interleaver[];
    int            x_ext[];  // extrinsic memory X, natural order
    bit            x_hard[];
    bit            x_flag[];
    int            sys[];
    int            par[];
    int            apr[];
    bit            hard_prev[];
    bit            flag_prev[];
    bit            flag[];
    int            tail[2][6];
    int            ext[];
    bit            decision[];
    bit            changed[];
    int            position;
    bit            unchanged;
    bit            odd_unchanged;
    int            stable;
    bit            pass;
    int            h;
    int            dec;
    bit            esd;
    int            threshold;
    int            first_with_decisions;
    stn_half_record record;

    k = int'(d.k);
    f = int'(d.f);
    limit = int'(d.iter_limit);
    if (d0.size() != k + 4 || d1.size() != k + 4 || d2.size() != k + 4)
      $fatal(1, "stn_turbo_model: streams must hold K + 4 = %0d values", k + 4);
    // The mode goes through a variable because Verilator 5.052 passes the
    // comparison to the constructor without masking it to one bit.
    max_log = (d.mode == MODE_MAX_LOG);
    if (radix4) begin
      siso_r4 = new(k, max_log, int'(d.ext_scale));
      siso = siso_r4;
    end else begin
      siso = new(k, max_log, int'(d.ext_scale), segments);
    end
    siso.exchange = !no_exchange;
    siso.keep_events = trace != null && trace.detail;
    interleaver = new[k];
    for (int j = 0; j < k; j++) interleaver[j] = stn_qpp_table::pi(k, int'(d.f1), int'(d.f2), j);
    x_ext = new[k];
    x_hard = new[k];
    x_flag = new[k];
    flag_prev = new[k];
    sys = new[k];
    par = new[k];
    apr = new[k];
    hard_prev = new[k];
    for (int i = 0; i < 2; i++) begin
      tail[i][0] = d0[k + 2 * i];
      tail[i][1] = d1[k + 2 * i];
      tail[i][2] = d2[k + 2 * i];
      tail[i][3] = d0[k + 2 * i + 1];
      tail[i][4] = d1[k + 2 * i + 1];
      tail[i][5] = d2[k + 2 * i + 1];
    end

    // decisions from half-iteration 2S - 1
    esd = d.esd_en && d.esd_start != 0;
    threshold = int'(d.esd_threshold);
    first_with_decisions = 2 * int'(d.esd_start) - 1;

    stop = STOP_NONE;
    stable = 0;
    odd_unchanged = 1'b0;
    pass = 1'b0;
    h = 0;
    while (stop == STOP_NONE) begin
      h++;
      dec = (h % 2 == 1) ? 0 : 1;

      // decoder inputs in stage order
      for (int j = 0; j < k; j++) begin
        position = (dec == 0) ? j : interleaver[j];
        sys[j] = d0[position];
        par[j] = (dec == 0) ? d1[j] : d2[j];
        apr[j] = x_ext[position];
        hard_prev[j] = x_hard[position];
        flag_prev[j] = x_flag[position];
      end
      siso.half_iteration_esd(dec, h == 1, h <= 2, esd && h >= first_with_decisions,
                              esd && (h == first_with_decisions || h == first_with_decisions + 1), threshold,
                              sys, par, apr, hard_prev, flag_prev, tail[dec], ext, decision, changed, flag);

      // write back in place
      unchanged = 1'b1;
      for (int j = 0; j < k; j++) begin
        position = (dec == 0) ? j : interleaver[j];
        x_ext[position] = ext[j];
        x_hard[position] = decision[j];
        x_flag[position] = flag[j];
        if (changed[j]) unchanged = 1'b0;
      end

      // stability counter
      if (h % 2 == 1) odd_unchanged = unchanged;
      else if (odd_unchanged && unchanged) stable++;
      else stable = 0;

      // stop rules in order
      pass = stn_crc::passes(int'(d.crc_len), int'(d.crc_poly), x_hard, f);
      if (d.crc_stop && d.crc_len != 0 && pass) stop = STOP_CRC;
      else if (h % 2 == 0 && d.sign_count != 0 && stable >= int'(d.sign_count)) stop = STOP_SIGN;
      else if (h >= 2 * limit) stop = STOP_LIMIT;

      if (trace != null) begin
        record = new();
        record.h = h;
        record.dec = dec;
        record.esd_active = siso.esd_active;
        record.first_decide = esd && (h == first_with_decisions || h == first_with_decisions + 1);
        record.decided_new = siso.decided_new;
        record.decided_total = siso.decided_total;
        record.metric_stages = siso.metric_stages;
        record.dstate_reads = siso.dstate_reads;
        record.dstate_writes = siso.dstate_writes;
        record.last_decided = siso.last_decided;
        record.last_accepted = siso.last_accepted;
        record.decided_bits = siso.decided_bits;
        record.flagged_kept = siso.flagged_kept;
        record.flagged_words = 0;
        record.changed_count = 0;
        for (int j = 0; j < k; j++) begin
          if (x_flag[j]) record.flagged_words++;
          if (changed[j]) record.changed_count++;
        end
        record.crc_pass = pass;
        if (trace.detail) begin
          record.hard = x_hard;
          record.flag = x_flag;
          record.ext = x_ext;
          record.events = siso.events;
        end
        trace.half.push_back(record);
      end
    end

    if (trace != null) begin
      trace.x_flag = x_flag;
      trace.sign_holds = (h % 2 == 0 && d.sign_count != 0 && stable >= int'(d.sign_count));
      for (int i = 0; i < 2; i++) begin
        trace.decided[i] = new[k];
        for (int j = 0; j < k; j++) trace.decided[i][j] = siso.decided_state(i, j);
      end
    end

    hard = x_hard;
    half_iters = h;
    if (d.crc_len == 0) crc = CRC_NOT_CHECKED;
    else crc = pass ? CRC_PASS : CRC_FAIL;
  endfunction

  // Bits F to K - 1, bit n in byte n / 8 at bit n mod 8
  static function void pack(int k, int f, input bit hard[], output byte bytes[]);
    bytes = new[(k - f + 7) / 8];
    for (int n = 0; n < k - f; n++) begin
      if (hard[f + n]) bytes[n / 8] = bytes[n / 8] | byte'(1 << (n % 8));
    end
  endfunction
endclass
