// ONE JOB OF A TEST
// The descriptor fields are drawn by one randomize() call. The generator sets the
// shape knobs from its own seed first, because the solver spreads values poorly across
// implication branches, and the data arrays are filled afterwards from the job's seed.
class stn_tb_job;
  localparam int CRC_CHOICES = 5;
  localparam int CRC_LENS[CRC_CHOICES] = '{24, 24, 16, 8, 0};
  localparam int CRC_POLYS[CRC_CHOICES] = '{'h864CFB, 'h800063, 'h1021, 'h9B, 0};

  // DRAWN FIELDS
  rand int       k_index;
  rand int       k;
  rand int       rows;  // sub-block interleaver rows R
  rand int       f;
  rand int       ncb;
  rand int       e;
  rand int       rv;
  rand int       crc_choice;
  rand int       crc_len;
  rand bit       crc_stop;
  rand bit       max_log;
  rand int       scale;
  rand int       iter_limit;
  rand int       sign_count;
  rand bit       sb_write;
  rand bit       irq;
  rand int       snr_tenths;  // Eb/N0 in 0.1 dB
  rand bit       esd_en;
  rand int       esd_threshold;
  rand int       esd_start;

  // SHAPE KNOBS, set before randomize()
  int            k_class;  // 0 K = 40, 1 small, 2 middle, 3 large, 4 K = 6,144, 5 any
  int            k_want;  // 0 or a fixed K
  bit            f_zero;
  bit            ncb_full;
  bit            e_full;
  bit            e_repeat;  // E beyond one walk, so SB_WRITE
  bit            scale_full;
  bit            sign_off;
  int            esd_mode;  // 0 off, 1 on, 2 either

  // JOB STATE
  int            num;  // generator count, names the job in case lines
  int            seq;  // submission order since reset
  int            index;  // ring index, modulo 32
  desc_t         d;
  bit [31:0]     reserved[4];  // words 7, 13, 14 and 15
  int            perm[32];
  byte           llr[];  // channel bytes, or the information bytes of an encode job
  bit            info[];  // transmitted block, K bits with the filler
  bit            noiseless;  // channel bytes at or beyond the saturation value
  bit            check_info;  // decoded bits must equal the transmitted ones
  stn_job_result exp;
  real           es_n0;
  int unsigned   seed;
  string         what;  // short description for the log
  bit            blocked;  // behind a job that halts dispatch
  bit            consumed;
  longint        submit_cycle;
  longint        done_cycle;
  bit [31:0]     cmpl[CMPL_WORDS];
  byte           out_init[];  // output buffer and the bytes after it, before the job
  byte           sb_init[];  // soft-buffer output and the bytes after it, before the job

  // HARQ
  byte           sb_old[];  // SB_IN contents the job combines with
  byte           sb_in_init[];  // separate SB_IN buffer and the bytes after it
  bit            sb_shared;  // SB_IN equals SB_OUT
  bit            sb_placed;  // soft-buffer addresses set by the test
  bit            keep;  // buffers stay in memory after the completion
  int            walks;

  // ENCODE
  byte           enc_bytes[];  // expected rate-matched bytes

  // EXPECTED ACCESS COUNTERS
  stn_decode_trace trace;
  longint        acc_exp[ACC_COUNTERS];
  longint        dropped_max;

  // CONSTRAINTS
  constraint c_size {
    k_index inside {[0 : 187]};
    k inside {[40 : 6144]};
    k_class == 0 -> k_index == 0;
    k_class == 1 -> k_index inside {[0 : 59]};
    k_class == 2 -> k_index inside {[60 : 123]};
    k_class == 3 -> k_index inside {[124 : 187]};
    k_class == 4 -> k_index == 187;
    if (k_index < 60) k == 40 + 8 * k_index;
    else if (k_index < 92) k == 512 + 16 * (k_index - 59);
    else if (k_index < 124) k == 1024 + 32 * (k_index - 91);
    else k == 2048 + 64 * (k_index - 123);
    k_want == 0 || k == k_want;
  }

  constraint c_crc {
    crc_choice inside {[0 : CRC_CHOICES - 1]};
    crc_choice inside {0, 1} -> crc_len == 24;
    crc_choice == 2 -> crc_len == 16;
    crc_choice == 3 -> crc_len == 8;
    crc_choice == 4 -> crc_len == 0;
  }

  // Ncb leaves room for E of at least K/3 in one walk
  constraint c_geometry {
    rows inside {[2 : 193]};
    32 * rows >= k + 4;
    32 * rows <= k + 35;
    f inside {[0 : 40]};
    f <= k - crc_len - 1;
    f_zero -> f == 0;
    ncb inside {[64 : 18528]};
    ncb >= 32 * rows;
    ncb <= 96 * rows;
    ncb_full -> ncb == 96 * rows;
    3 * (ncb - 3 * (32 * rows - k - 4) - 2 * f) >= k;
    e inside {[1 : 32767]};
    3 * e >= k;
    !e_repeat -> e <= ncb - 3 * (32 * rows - k - 4) - 2 * f;
    !e_repeat && e_full -> e == ncb - 3 * (32 * rows - k - 4) - 2 * f;
    e_repeat -> e > ncb - 3 * (32 * rows - k - 4) - 2 * f;
    e_repeat -> e <= 4 * ncb;
    e_repeat -> sb_write;
  }

  constraint c_decoder {
    rv inside {[0 : 3]};
    scale inside {[1 : 16]};
    scale_full -> scale == 16;
    iter_limit inside {[1 : ITER_MAX]};
    sign_off -> sign_count == 0;
    !sign_off -> sign_count inside {[1 : 4]};
    snr_tenths inside {[0 : 45]};
    esd_threshold inside {[0 : 255]};
    esd_start inside {[1 : ITER_MAX]};
    esd_mode == 0 -> !esd_en;
    esd_mode == 1 -> esd_en;
  }

  // Descriptor, QPP pair and reserved words from the drawn fields
  function void post_randomize();
    stn_rng values = new(longint'(seed));
    d = '0;
    d.job_type = JOB_DECODE;
    d.k = K_W'(k);
    d.f = K_W'(f);
    d.f1 = QPP_F_W'(stn_qpp_table::f1_for(k));
    d.f2 = QPP_F_W'(stn_qpp_table::f2_for(k));
    d.crc_len = CRC_LEN_W'(crc_len);
    d.crc_poly = CRC_MAX'(CRC_POLYS[crc_choice]);
    d.crc_stop = crc_stop;
    d.mode = max_log ? MODE_MAX_LOG : MODE_LOG_MAP;
    d.ext_scale = SCALE_W'(scale);
    d.iter_limit = ITER_W'(iter_limit);
    d.sign_count = SIGN_W'(sign_count);
    d.rv = 2'(rv);
    d.sb_write = sb_write;
    d.irq = irq;
    d.e = CB_W'(e);
    d.ncb = CB_W'(ncb);
    d.esd_en = esd_en;
    d.esd_threshold = 8'(esd_threshold);
    d.esd_start = ITER_W'(esd_start);
    foreach (reserved[i]) reserved[i] = values.next32();
    es_n0 = snr_tenths / 10.0 + 10.0 * $log10(real'(k - f) / real'(e));
  endfunction

  function int out_bytes();
    if (d.job_type == JOB_ENCODE) return (int'(d.e) + 7) / 8;
    return d.f < d.k ? (int'(d.k) - int'(d.f) + 7) / 8 : 0;
  endfunction

  // Bytes read from LLR_ADDR, before rounding to whole beats
  function int in_bytes();
    if (d.job_type == JOB_ENCODE) return d.f < d.k ? (int'(d.k) - int'(d.f) + 7) / 8 : 0;
    return int'(d.e);
  endfunction

  // Bits F to K - 1 of the transmitted block in the decoded-byte format
  function void info_bytes(output byte bytes[]);
    int first = int'(d.f);
    int count = int'(d.k) - first;
    bytes = new[(count + 7) / 8];
    foreach (bytes[i]) bytes[i] = 8'h00;
    for (int n = 0; n < count; n++) begin
      byte value = bytes[n/8];
      value[n%8] = info[first+n];
      bytes[n/8] = value;
    end
  endfunction

  function bit dispatch_error();
    return exp.status inside {STATUS_PARAM, STATUS_QPP};
  endfunction

  function bit is_encode();
    return d.job_type == JOB_ENCODE;
  endfunction

  function bit [31:0] word(int w);
    case (w)
      DESC_CTRL:
      return {d.rv, 1'b0, d.crc_len, 3'b000, d.ext_scale, d.sign_count, d.iter_limit, 1'b0,
              d.esd_en, d.crc_stop, d.mode, d.sb_write, d.harq, d.irq, d.job_type};
      DESC_SIZE: return {3'b000, d.f, 3'b000, d.k};
      DESC_QPP: return {6'b0, d.f2, 6'b0, d.f1};
      DESC_E: return {17'b0, d.e};
      DESC_NCB: return {17'b0, d.ncb};
      DESC_CRC_POLY: return {8'b0, d.crc_poly};
      DESC_ESD: return {20'b0, d.esd_start, d.esd_threshold};
      7: return reserved[0];
      DESC_LLR_ADDR: return d.llr_addr;
      DESC_SB_IN_ADDR: return d.sb_in_addr;
      DESC_SB_OUT_ADDR: return d.sb_out_addr;
      DESC_OUT_ADDR: return d.out_addr;
      DESC_TAG: return d.tag;
      default: return reserved[w-12];
    endcase
  endfunction

  function string describe();
    if (is_encode()) begin
      return $sformatf("encode K=%0d F=%0d E=%0d Ncb=%0d rv=%0d f1=%0d f2=%0d irq=%0d %s", d.k,
                       d.f, d.e, d.ncb, d.rv, d.f1, d.f2, d.irq, what);
    end
    return $sformatf("K=%0d F=%0d E=%0d Ncb=%0d rv=%0d f1=%0d f2=%0d mode=%0d scale=%0d crc=%0d/%0h stop=%0d iter=%0d sign=%0d sb=%0d harq=%0d%s esd=%0d/%0d/%0d irq=%0d EsN0=%.2f %s",
                     d.k, d.f, d.e, d.ncb, d.rv, d.f1, d.f2, d.mode, d.ext_scale, d.crc_len,
                     d.crc_poly, d.crc_stop, d.iter_limit, d.sign_count, d.sb_write, d.harq,
                     sb_shared ? " shared" : "", d.esd_en, d.esd_threshold, d.esd_start, d.irq,
                     es_n0, what);
  endfunction
endclass

// JOB GENERATOR
class stn_tb_jobgen;
  localparam int STANDARD_PERM[32] = '{0, 16, 8, 24, 4, 20, 12, 28, 2, 18, 10, 26, 6, 22, 14, 30,
                                       1, 17, 9, 25, 5, 21, 13, 29, 3, 19, 11, 27, 7, 23, 15, 31};

  stn_rng rng;
  int     count;
  int     esd_pct;  // share of random jobs with early state decision
  int     random_pair_pct;  // share of random jobs with a QPP pair off the table
  int     repeat_pct;  // share of random jobs with E beyond one walk

  function new(longint unsigned seed);
    rng = new(seed);
  endfunction

  function int range(int lo, int hi);
    return lo + int'(rng.next32() % 32'(hi - lo + 1));
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  // Size class skewed to small blocks, with a tail up to 6,144
  function int pick_class(int large_pct);
    if (chance(large_pct)) return chance(30) ? 4 : 3;
    if (chance(10)) return 0;
    if (chance(70)) return 1;
    return 2;
  endfunction

  function int pick_k(int large_pct);
    case (pick_class(large_pct))
      0: return stn_qpp_table::k_at(0);
      1: return stn_qpp_table::k_at(range(0, 59));
      2: return stn_qpp_table::k_at(range(60, 123));
      3: return stn_qpp_table::k_at(range(124, 186));
      default: return stn_qpp_table::k_at(187);
    endcase
  endfunction

  // Draws the fields of a decode job. k_want fixes K when not zero.
  function stn_tb_job draw(int k_want, int large_pct = 5);
    stn_tb_job j = new();
    j.num = count++;
    j.seed = rng.next32();
    j.perm = STANDARD_PERM;
    j.k_class = k_want != 0 ? 5 : pick_class(large_pct);
    j.k_want = k_want;
    j.f_zero = chance(50);
    j.ncb_full = chance(50);
    j.e_full = chance(40);
    j.e_repeat = chance(repeat_pct);
    j.scale_full = chance(30);
    j.sign_off = chance(60);
    j.esd_mode = chance(esd_pct) ? 1 : 0;
    j.srandom(j.seed);
    if (!j.randomize()) $fatal(1, "stn_tb_jobgen: no solution for job %0d", j.num);
    if (chance(random_pair_pct)) random_pair(j);
    return j;
  endfunction

  // A valid decode job at block size k, its fields drawn at random
  function stn_tb_job make(int k);
    return draw(k);
  endfunction

  // A valid (f1, f2) off the table: f1 odd and f2 even, every odd prime factor of K
  // dividing f2 and not f1
  function void random_pair(stn_tb_job j);
    int k = int'(j.d.k);
    int primes[$];
    int product = 2;
    int rest = k;
    int f1;
    int f2;
    while (rest % 2 == 0) rest /= 2;
    for (int p = 3; p <= rest; p += 2) begin
      if (rest % p == 0) begin
        primes.push_back(p);
        product *= p;
        while (rest % p == 0) rest /= p;
      end
    end
    // both coefficients fit the 10-bit descriptor fields
    f2 = product * range(0, (k - 1 < 1023 ? k - 1 : 1023) / product);
    f1 = 1;
    for (int tries = 0; tries < 1000; tries++) begin
      int candidate = 2 * range(0, (k < 1024 ? k : 1024) / 2 - 1) + 1;
      int divisible = 0;
      foreach (primes[i]) if (candidate % primes[i] == 0) divisible++;
      if (divisible == 0) begin
        f1 = candidate;
        break;
      end
    end
    j.d.f1 = QPP_F_W'(f1);
    j.d.f2 = QPP_F_W'(f2);
    if (!stn_qpp_table::is_permutation(k, f1, f2)) begin
      $fatal(1, "stn_tb_jobgen: pair (%0d, %0d) at K = %0d is not a permutation", f1, f2, k);
    end
    stn_tb_cover::hit("qpp_random_pair");
  endfunction

  // A further transmission of a job's block: same descriptor, own seed and reserved words
  function stn_tb_job copy(stn_tb_job source);
    stn_tb_job j = new();
    j.num = count++;
    j.seed = rng.next32();
    j.d = source.d;
    j.perm = source.perm;
    j.info = source.info;
    j.es_n0 = source.es_n0;
    j.noiseless = source.noiseless;
    j.check_info = source.check_info;
    foreach (j.reserved[i]) j.reserved[i] = rng.next32();
    return j;
  endfunction

  // Information bits, encoding, rate matching and the channel
  function void make_llr(stn_tb_job j);
    process p = process::self();
    p.srandom(j.seed);
    stn_channel::make_block(int'(j.d.k), int'(j.d.f), int'(j.d.crc_len), int'(j.d.crc_poly),
                            j.info);
    send(j);
  endfunction

  // Encodes the job's block for its own rv, E and Ncb, so one block can be sent several times
  function void send(stn_tb_job j);
    bit e_bits[];
    transmitted_bits(j, e_bits);
    if (j.noiseless) noiseless(e_bits, j.seed, j.llr);
    else stn_channel::channel(e_bits, j.es_n0, j.seed, j.llr);
  endfunction

  // The E rate-matched bits of the job's block, repeated past the non-null positions
  static function void transmitted_bits(stn_tb_job j, output bit e_bits[]);
    int d0[];
    int d1[];
    int d2[];
    bit once[];
    int k = int'(j.d.k);
    int f = int'(j.d.f);
    int e = int'(j.d.e);
    int n = non_null(k, f, int'(j.d.ncb), j.perm);
    stn_channel::encode(k, f, int'(j.d.f1), int'(j.d.f2), j.info, d0, d1, d2);
    stn_channel::rate_match(k, f, e < n ? e : n, int'(j.d.ncb), int'(j.d.rv), j.perm, d0, d1, d2,
                            once);
    e_bits = new[e];
    foreach (e_bits[i]) e_bits[i] = once[i%n];
  endfunction

  // Non-null circular-buffer positions below Ncb
  static function int non_null(int k, int f, int ncb, input int perm[32]);
    int stream[];
    int index[];
    int count = 0;
    stn_rm_model::cb_map(k, f, perm, stream, index);
    for (int q = 0; q < ncb; q++) if (stream[q] >= 0) count++;
    return count;
  endfunction

  // Every byte at 31 or beyond, so every value saturates in the block, -128 among them
  function void noiseless(input bit e_bits[], int unsigned seed, output byte llr[]);
    stn_rng values = new(longint'(seed));
    llr = new[e_bits.size()];
    foreach (e_bits[i]) begin
      int magnitude = CH_MAX + int'(values.next32() % 97);
      if (e_bits[i] && values.next32() % 8 == 0) llr[i] = -128;
      else llr[i] = byte'(e_bits[i] ? -magnitude : magnitude);
    end
  endfunction
endclass
