// TEST-DATA GENERATOR
class stn_channel;
  // F filler zeros, random payload, CRC so that the block passes
  static function void make_block(int k, int f, int crc_len, int crc_poly, output bit c[]);
    int unsigned r;
    if (k - f < crc_len) $fatal(1, "stn_channel: %0d bits after the filler cannot hold a %0d-bit CRC", k - f, crc_len);
    c = new[k];
    for (int i = f; i < k - crc_len; i++) c[i] = 1'($urandom_range(1, 0));
    r = stn_crc::remainder(crc_len, crc_poly, c, f, k - crc_len);
    for (int i = 0; i < crc_len; i++) c[k - crc_len + i] = r[crc_len-1-i];
  endfunction

  // Recursive systematic encoder, feedback 1 + D^2 + D^3, parity 1 + D + D^3,
  // then three termination steps. Gives z[0..K-1], then tail x and z.
  static function void rsc(input bit u[], output bit z[], output bit tail_x[3], output bit tail_z[3]);
    bit a1;
    bit a2;
    bit a3;
    bit a;
    z = new[u.size()];
    a1 = 0;
    a2 = 0;
    a3 = 0;
    foreach (u[i]) begin
      a = u[i] ^ a2 ^ a3;
      z[i] = a ^ a1 ^ a3;
      a3 = a2;
      a2 = a1;
      a1 = a;
    end
    for (int i = 0; i < 3; i++) begin
      tail_x[i] = a2 ^ a3;
      tail_z[i] = a1 ^ a3;
      a3 = a2;
      a2 = a1;
      a1 = 0;
    end
  endfunction

  // d0, d1, d2 of K + 4 values, filler positions of d0 and d1 are NULL_BIT
  static function void encode(int k, int f, int f1, int f2, input bit c[],
      output int d0[], output int d1[], output int d2[]);
    bit interleaved[];
    bit z1[];
    bit z2[];
    bit x1_tail[3];
    bit z1_tail[3];
    bit x2_tail[3];
    bit z2_tail[3];
    if (c.size() != k) $fatal(1, "stn_channel: block holds %0d bits, K is %0d", c.size(), k);
    interleaved = new[k];
    for (int i = 0; i < k; i++) interleaved[i] = c[stn_qpp_table::pi(k, f1, f2, i)];
    rsc(c, z1, x1_tail, z1_tail);
    rsc(interleaved, z2, x2_tail, z2_tail);

    d0 = new[k + 4];
    d1 = new[k + 4];
    d2 = new[k + 4];
    for (int i = 0; i < k; i++) begin
      d0[i] = (i < f) ? NULL_BIT : int'(c[i]);
      d1[i] = (i < f) ? NULL_BIT : int'(z1[i]);
      d2[i] = int'(z2[i]);
    end

    // tails of TS 36.212 Section 5.1.3.2.2
    d0[k] = int'(x1_tail[0]);
    d1[k] = int'(z1_tail[0]);
    d2[k] = int'(x1_tail[1]);
    d0[k + 1] = int'(z1_tail[1]);
    d1[k + 1] = int'(x1_tail[2]);
    d2[k + 1] = int'(z1_tail[2]);
    d0[k + 2] = int'(x2_tail[0]);
    d1[k + 2] = int'(z2_tail[0]);
    d2[k + 2] = int'(x2_tail[1]);
    d0[k + 3] = int'(z2_tail[1]);
    d1[k + 3] = int'(x2_tail[2]);
    d2[k + 3] = int'(z2_tail[2]);
  endfunction

  // E bits from k0 of rv, skipping nulls and wrapping at Ncb as often as E needs
  static function void rate_match(int k, int f, int e, int ncb, int rv, input int perm[32],
      input int d0[], input int d1[], input int d2[], output bit e_bits[]);
    int stream[];
    int index[];
    int start;
    int count;
    int q;
    int bit_value;
    stn_rm_model::cb_map(k, f, perm, stream, index);
    if (ncb > stream.size()) $fatal(1, "stn_channel: Ncb %0d above KW %0d", ncb, stream.size());
    e_bits = new[e];
    count = 0;
    for (q = 0; q < ncb; q++) if (stream[q] >= 0) count++;
    if (count == 0) $fatal(1, "stn_channel: no non-null position within Ncb");
    start = stn_rm_model::k0(k, ncb, rv);
    count = 0;
    for (int j = 0; count < e; j++) begin
      q = (start + j) % ncb;
      if (stream[q] < 0) continue;
      case (stream[q])
        0: bit_value = d0[index[q]];
        1: bit_value = d1[index[q]];
        default: bit_value = d2[index[q]];
      endcase
      if (bit_value == NULL_BIT) $fatal(1, "stn_channel: null bit at circular-buffer position %0d", q);
      e_bits[count] = bit_value[0];
      count++;
    end
  endfunction

  // BPSK (bit 0 gives +1) over AWGN, LLR 2y/sigma^2 in 1/4 nat
  static function void channel(input bit e_bits[], real es_n0_db, int unsigned seed, output byte llr[]);
    stn_rng rng;
    real    sigma;
    real    y;
    int     value;
    rng = new(longint'(seed));
    sigma = $sqrt(1.0 / (2.0 * $pow(10.0, es_n0_db / 10.0)));
    llr = new[e_bits.size()];
    foreach (e_bits[i]) begin
      y = (e_bits[i] ? -1.0 : 1.0) + sigma * rng.gauss();
      value = int'(8.0 * y / (sigma * sigma));
      llr[i] = byte'((value > EXT_MAX) ? EXT_MAX : (value < -EXT_MAX) ? -EXT_MAX : value);
    end
  endfunction
endclass
