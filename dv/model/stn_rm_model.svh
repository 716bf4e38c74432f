// RATE RECOVERY
class stn_rm_model;
  // SUB-BLOCK GEOMETRY
  static function int rows(int k);
    return (k + 4 + 31) / 32;
  endfunction

  static function int kpi(int k);
    return 32 * rows(k);
  endfunction

  static function int nd(int k);
    return kpi(k) - (k + 4);
  endfunction

  static function int kw(int k);
    return 3 * kpi(k);
  endfunction

  static function int k0(int k, int ncb, int rv);
    int r;
    r = rows(k);
    return r * (2 * ((ncb + 8 * r - 1) / (8 * r)) * rv + 2);
  endfunction

  // largest E that one walk of the circular buffer is sure to hold
  static function int max_e(int k, int f, int ncb);
    return ncb - 3 * nd(k) - 2 * f;
  endfunction

  // N, the non-null positions below Ncb
  static function int non_null(int k, int f, int ncb, input int perm[32]);
    int stream[];
    int index[];
    int count;
    cb_map(k, f, perm, stream, index);
    count = 0;
    for (int q = 0; q < ncb; q++) if (stream[q] >= 0) count++;
    return count;
  endfunction

  // WK = ceil(E / N)
  static function int walks(int k, int f, int e, int ncb, input int perm[32]);
    int n;
    n = non_null(k, f, ncb, perm);
    return (e + n - 1) / n;
  endfunction

  static function void check_perm(input int perm[32]);
    bit seen[32];
    foreach (perm[c]) begin
      if (perm[c] < 0 || perm[c] > 31 || seen[perm[c]])
        $fatal(1, "stn_rm_model: column table is not a permutation of 0 to 31");
      seen[perm[c]] = 1'b1;
    end
  endfunction

  // Stream (0 to 2) and index n of every circular-buffer position, -1 for a null
  static function void cb_map(int k, int f, input int perm[32], output int stream[], output int index[]);
    int r;
    int kp;
    int nulls;
    int y;
    r = rows(k);
    kp = 32 * r;
    nulls = kp - (k + 4);
    check_perm(perm);
    stream = new[3 * kp];
    index = new[3 * kp];
    for (int m = 0; m < kp; m++) begin
      y = perm[m / r] + 32 * (m % r);
      place(nulls, f, 0, y, stream[m], index[m]);
      place(nulls, f, 1, y, stream[kp + 2 * m], index[kp + 2 * m]);
      place(nulls, f, 2, (y + 1) % kp, stream[kp + 2 * m + 1], index[kp + 2 * m + 1]);
    end
  endfunction

  static function void place(int nulls, int f, int s, int y, output int stream, output int index);
    if (y < nulls || (s < 2 && y - nulls < f)) begin
      stream = -1;
      index = -1;
    end else begin
      stream = s;
      index = y - nulls;
    end
  endfunction

  static function int sat(int x, int m);
    return (x > m) ? m : (x < -m) ? -m : x;
  endfunction

  // Walks from k0 over Ncb positions until every LLR is taken, then the
  // natural-order streams. An empty sb_old is a first transmission.
  static function void recover(int k, int f, int e, int ncb, int rv, input int perm[32],
      input byte llr[], input byte sb_old[], output int d0[], output int d1[], output int d2[],
      output byte sb_new[]);
    int stream[];
    int index[];
    int start;
    int taken;
    int q;
    int fresh;
    int value;
    int walk_count;
    int non_null_count;
    cb_map(k, f, perm, stream, index);
    if (ncb > stream.size()) $fatal(1, "stn_rm_model: Ncb %0d above KW %0d", ncb, stream.size());
    if (sb_old.size() != 0 && sb_old.size() < ncb) $fatal(1, "stn_rm_model: old soft buffer shorter than Ncb");
    if (llr.size() < e) $fatal(1, "stn_rm_model: %0d LLRs given, E is %0d", llr.size(), e);

    // s_0, nulls held at zero whatever the old buffer holds
    sb_new = new[ncb];
    non_null_count = 0;
    for (q = 0; q < ncb; q++) begin
      if (stream[q] < 0) begin
        sb_new[q] = 0;
        continue;
      end
      non_null_count++;
      sb_new[q] = (sb_old.size() != 0) ? byte'(sat(int'(sb_old[q]), CH_MAX)) : 8'sd0;
    end
    walk_count = (e + non_null_count - 1) / non_null_count;

    // walks, saturating walk by walk
    start = k0(k, ncb, rv);
    taken = 0;
    for (int walk = 0; walk < walk_count; walk++) begin
      for (int j = 0; j < ncb; j++) begin
        q = (start + j) % ncb;
        if (stream[q] < 0) continue;
        if (taken >= e) break;
        fresh = sat(int'(llr[taken]), CH_MAX);
        taken++;
        sb_new[q] = byte'(sat(int'(sb_new[q]) + fresh, CH_MAX));
      end
    end

    // decoder streams
    d0 = new[k + 4];
    d1 = new[k + 4];
    d2 = new[k + 4];
    for (q = 0; q < ncb; q++) begin
      if (stream[q] < 0) continue;
      value = int'(sb_new[q]);
      case (stream[q])
        0: d0[index[q]] = value;
        1: d1[index[q]] = value;
        default: d2[index[q]] = value;
      endcase
    end
    for (int n = 0; n < f; n++) begin
      d0[n] = CH_MAX;
      d1[n] = 0;
    end
  endfunction
endclass
