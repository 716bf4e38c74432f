// COMPLETION AND MEMORY CHECKS
class stn_tb_scoreboard;
  stn_tb_axi_mem mem;
  int            checked;

  function new(stn_tb_axi_mem mem);
    this.mem = mem;
  endfunction

  function void check_bytes(stn_tb_job j, string field, bit [31:0] addr, input byte expected[],
                            int first, int last);
    for (int i = first; i < last; i++) begin
      byte seen = mem.read_byte(addr + 32'(i));
      if (seen != expected[i]) begin
        stn_tb_report::fail(j.num, $sformatf("%s byte %0d", field, i),
                            $sformatf("0x%02h", expected[i]), $sformatf("0x%02h", seen));
        return;
      end
    end
  endfunction

  function void check_completion(stn_tb_job j);
    bit [31:0] result = j.cmpl[CMPL_RESULT];
    stn_tb_report::check_hex(j.num, "STATUS", j.exp.status, result[7:0]);
    stn_tb_report::check_int(j.num, "STOP", j.exp.stop, result[9:8]);
    stn_tb_report::check_int(j.num, "CRC", j.exp.crc, result[11:10]);
    stn_tb_report::check_int(j.num, "SB_INVALID", j.exp.sb_invalid, result[12]);
    stn_tb_report::check_int(j.num, "HALT", j.exp.halt, result[13]);
    stn_tb_report::check_int(j.num, "HALF_ITERS", j.exp.half_iters, result[20:16]);
    stn_tb_report::check_hex(j.num, "RESULT reserved bits", 0, {result[31:21], result[15:14]});
    stn_tb_report::check_hex(j.num, "TAG", j.d.tag, j.cmpl[CMPL_TAG]);
    if (j.dispatch_error()) begin
      stn_tb_report::check_int(j.num, "CYCLES", 0, j.cmpl[CMPL_CYCLES]);
    end else if (j.cmpl[CMPL_CYCLES] == 0) begin
      stn_tb_report::fail(j.num, "CYCLES", "above zero", "0");
    end
    check_access(j);
    for (int w = CMPL_ACC_BASE + ACC_COUNTERS; w < CMPL_WORDS; w++) begin
      stn_tb_report::check_hex(j.num, $sformatf("completion word %0d", w), 0, j.cmpl[w]);
    end
    cover_result(j);
  endfunction

  // Counters 0 to 9 exactly, DROPPED within its bound, all zero for an encode job or an error
  function void check_access(stn_tb_job j);
    for (int m = 0; m < ACC_COUNTERS; m++) begin
      acc_counter_e counter = acc_counter_e'(m);
      longint seen = longint'(j.cmpl[CMPL_ACC_BASE+m]);
      if (counter != ACC_DROPPED) begin
        stn_tb_report::check_int(j.num, counter.name(), j.acc_exp[m], seen);
      end else if (seen > j.dropped_max) begin
        stn_tb_report::fail(j.num, counter.name(), $sformatf("at most %0d", j.dropped_max),
                            $sformatf("%0d", seen));
      end else if (seen != 0) begin
        stn_tb_cover::hit("dropped_nonzero");
      end
    end
  endfunction

  function void cover_result(stn_tb_job j);
    stn_tb_cover::hit($sformatf("status_%s", j.exp.status.name()));
    if (j.exp.status != STATUS_OK && !j.is_encode()) stn_tb_cover::hit("stop_STOP_NONE");
    if (j.exp.status != STATUS_OK) return;
    if (j.is_encode()) begin
      stn_tb_cover::hit("encode");
      stn_tb_cover::hit($sformatf("encode_rv_%0d", j.d.rv));
      if (j.d.f != 0) stn_tb_cover::hit("encode_filler");
      if (j.walks > 1) stn_tb_cover::hit("encode_repeat");
      return;
    end
    stn_tb_cover::hit($sformatf("stop_%s", j.exp.stop.name()));
    stn_tb_cover::hit($sformatf("crc_%s", j.exp.crc.name()));
    if (j.exp.stop == STOP_CRC) begin
      stn_tb_cover::hit(j.exp.half_iters % 2 == 1 ? "crc_stop_odd_half" : "crc_stop_even_half");
    end
    stn_tb_cover::hit(j.d.mode == MODE_MAX_LOG ? "mode_max_log" : "mode_log_map");
    if (j.d.k == K_MIN) stn_tb_cover::hit("k_40");
    if (j.d.k == K_MAX) stn_tb_cover::hit("k_6144");
    if (j.d.k > K_MIN && j.d.k < 512) stn_tb_cover::hit("k_below_512");
    if (j.d.f != 0) stn_tb_cover::hit("filler");
    if (j.d.sb_write) stn_tb_cover::hit("sb_write");
    stn_tb_cover::hit($sformatf("rv_%0d", j.d.rv));
    if (j.d.harq) stn_tb_cover::hit($sformatf("rv_harq_%0d", j.d.rv));
    else stn_tb_cover::hit($sformatf("rv_first_%0d", j.d.rv));
    if (j.d.ncb != CB_W'(stn_rm_model::kw(int'(j.d.k)))) stn_tb_cover::hit("ncb_below_kw");
    if (j.d.f1 != QPP_F_W'(stn_qpp_table::f1_for(int'(j.d.k)))
        || j.d.f2 != QPP_F_W'(stn_qpp_table::f2_for(int'(j.d.k)))) begin
      stn_tb_cover::hit("qpp_pair_off_table");
    end
    if (j.d.harq) stn_tb_cover::hit(j.sb_shared ? "harq_shared" : "harq_separate");
    if (j.walks > 1) stn_tb_cover::hit("repeat_walks");
    if (j.d.e > j.d.ncb) stn_tb_cover::hit("repeat_e_above_ncb");
    if (j.d.harq) begin
      int high;
      int low;
      stn_tb_expect::saturation(j, high, low);
      if (high > 0) stn_tb_cover::hit("harq_saturate_high_wrapped");
      if (low > 0) stn_tb_cover::hit("harq_saturate_low_wrapped");
    end
    if (j.d.esd_en) begin
      int decided = stn_tb_expect::decided_stages(j);
      stn_tb_cover::hit("esd_on");
      if (decided > 0) stn_tb_cover::hit("esd_decided");
      if (j.trace != null && j.trace.half.size() != 0 && j.trace.half[0].decided_new > 0) begin
        stn_tb_cover::hit("esd_decided_first_half");
        if (j.exp.stop == STOP_LIMIT && j.exp.crc == CRC_FAIL) begin
          stn_tb_cover::hit("esd_first_half_then_crc_fail_at_limit");
        end
      end
      if (stn_tb_expect::decided_at_window_edge(j)) stn_tb_cover::hit("esd_window_edge");
      if (stn_tb_expect::decided_at_segment_edge(j)) stn_tb_cover::hit("esd_segment_edge");
    end
  endfunction

  // Decoded bytes, soft buffer and the bytes after each buffer
  function void check_memory(stn_tb_job j, stn_tb_windows windows);
    int n = j.out_bytes();
    if (j.is_encode()) begin
      check_encoded(j, windows);
      return;
    end
    if (j.exp.status == STATUS_OK) begin
      if (j.exp.decoded.size() != n) begin
        stn_tb_report::fail(j.num, "model decoded length", $sformatf("%0d", n),
                            $sformatf("%0d", j.exp.decoded.size()));
      end else begin
        check_bytes(j, "decoded", j.d.out_addr, j.exp.decoded, 0, n);
      end
      check_written(j, windows.find_job(j.num, STREAM_DEC_WR), "decoded byte");
      if (j.check_info) check_transmitted(j);
    end else if (j.exp.status != STATUS_AXI_DEC_WR) begin
      check_bytes(j, "decoded buffer of a failed job", j.d.out_addr, j.out_init, 0, n);
    end
    check_bytes(j, "after decoded buffer", j.d.out_addr, j.out_init, n, j.out_init.size());

    if (j.sb_in_init.size() != 0) begin
      check_bytes(j, "separate soft-buffer input", j.d.sb_in_addr, j.sb_in_init, 0,
                  j.sb_in_init.size());
    end
    if (!j.d.sb_write || j.dispatch_error()) return;
    if (j.exp.status == STATUS_OK) begin
      stn_tb_window w = windows.find_job(j.num, STREAM_SB_WR);
      if (j.exp.sb_out.size() != int'(j.d.ncb)) begin
        stn_tb_report::fail(j.num, "model soft-buffer length", $sformatf("%0d", j.d.ncb),
                            $sformatf("%0d", j.exp.sb_out.size()));
      end else if (w != null) begin
        check_image(j, "soft buffer", w, j.exp.sb_out);
      end
      check_written(j, w, "soft-buffer byte");
      if (w != null && w.strobes != w.expected_strobes) begin
        stn_tb_report::fail(j.num, "soft-buffer bytes written", $sformatf("%0d (%0d walks)",
                            w.expected_strobes, j.walks), $sformatf("%0d", w.strobes));
      end
    end
    check_bytes(j, "after soft buffer", j.d.sb_out_addr, j.sb_init, int'(j.d.ncb), j.sb_init.size());
  endfunction

  // The last value the job wrote to each byte of its window. Jobs of one HARQ chain share
  // the buffer, so memory may already hold a later job's values.
  function void check_image(stn_tb_job j, string field, stn_tb_window w, input byte expected[]);
    foreach (expected[i]) begin
      if (w.written[i] && w.image[i] != expected[i]) begin
        stn_tb_report::fail(j.num, $sformatf("%s byte %0d", field, i), $sformatf("0x%02h",
                            expected[i]), $sformatf("0x%02h", w.image[i]));
        return;
      end
    end
  endfunction

  // Rate-matched bytes of an encode job, and nothing after them
  function void check_encoded(stn_tb_job j, stn_tb_windows windows);
    int n = j.out_bytes();
    if (j.exp.status == STATUS_OK) begin
      stn_tb_window w = windows.find_job(j.num, STREAM_ENC_WR);
      if (j.enc_bytes.size() != n) begin
        stn_tb_report::fail(j.num, "expected encoded length", $sformatf("%0d", n),
                            $sformatf("%0d", j.enc_bytes.size()));
      end else begin
        check_bytes(j, "encoded", j.d.out_addr, j.enc_bytes, 0, n);
      end
      check_written(j, w, "encoded byte");
    end else if (j.exp.status == STATUS_AXI_ENC_WR) begin
      for (int i = 0; i < n; i++) begin
        byte seen = mem.read_byte(j.d.out_addr + 32'(i));
        if (seen != j.out_init[i] && (j.enc_bytes.size() != n || seen != j.enc_bytes[i])) begin
          stn_tb_report::fail(j.num, $sformatf("encoded byte %0d after a write error", i),
                              "old or encoded value", $sformatf("0x%02h", seen));
          break;
        end
      end
    end else begin
      check_bytes(j, "output buffer of a failed encode job", j.d.out_addr, j.out_init, 0, n);
    end
    check_bytes(j, "after encoded buffer", j.d.out_addr, j.out_init, n, j.out_init.size());
  endfunction

  // Every byte of the buffer was strobed, so a byte that already held its value is not missed
  function void check_written(stn_tb_job j, stn_tb_window w, string field);
    if (w == null) begin
      stn_tb_report::fail(j.num, {field, " window"}, "registered", "missing");
    end else if (!w.all_written()) begin
      stn_tb_report::fail(j.num, $sformatf("%s %0d", field, w.first_unwritten()), "written",
                          "never strobed");
    end
  endfunction

  // On a noiseless channel the decoded bits are the transmitted ones, whatever the model says
  function void check_transmitted(stn_tb_job j);
    byte sent[];
    j.info_bytes(sent);
    if (sent.size() != j.exp.decoded.size()) begin
      stn_tb_report::fail(j.num, "model decoded length against the transmitted block",
                          $sformatf("%0d", sent.size()), $sformatf("%0d", j.exp.decoded.size()));
      return;
    end
    foreach (sent[i]) begin
      if (j.exp.decoded[i] != sent[i]) begin
        stn_tb_report::fail(j.num, $sformatf("model decoded byte %0d against the transmitted block",
                            i), $sformatf("0x%02h", sent[i]), $sformatf("0x%02h", j.exp.decoded[i]));
        break;
      end
    end
    check_bytes(j, "decoded against the transmitted block", j.d.out_addr, sent, 0, sent.size());
    stn_tb_cover::hit("transmitted_checked");
  endfunction
endclass
