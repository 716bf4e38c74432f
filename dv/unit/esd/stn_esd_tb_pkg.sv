package stn_esd_tb_pkg;

  import stn_pkg::*;
  import stn_model_pkg::*;

  localparam int UNDECIDED = -1;
  localparam int FLOOR = -128;

  // TRELLIS SETS
  // Written again here from the decoder note so that the model's functions
  // are checked against a second implementation
  class esd_trellis;
    static function bit [7:0] forward_mask(int state, int steps);
      bit [7:0] mask = '0;
      if (steps == 1) begin
        for (int a = 0; a < 2; a++) mask[4*a+(state>>1)] = 1'b1;
      end else begin
        for (int a = 0; a < 4; a++) mask[2*a+(state>>2)] = 1'b1;
      end
      return mask;
    endfunction

    static function bit [7:0] backward_mask(int state, int steps);
      bit [7:0] mask = '0;
      for (int s = 0; s < 8; s++) begin
        if (steps == 1 && (s >> 1) == (state & 3)) mask[s] = 1'b1;
        if (steps == 2 && ((s >> 2) & 1) == (state & 1)) mask[s] = 1'b1;
      end
      return mask;
    endfunction

    static function int decided_bit(int state, int next_state);
      return ((next_state >> 2) & 1) ^ ((state >> 1) & 1) ^ (state & 1);
    endfunction

    // Exactly one zero and every other state below -T, else -1
    static function int candidate(int alpha[8], int threshold);
      int zero_state = -1;
      for (int s = 0; s < 8; s++) begin
        if (alpha[s] == 0) begin
          if (zero_state >= 0) return -1;
          zero_state = s;
        end else if (alpha[s] >= -threshold) begin
          return -1;
        end
      end
      return zero_state;
    endfunction
  endclass

  // ALPHA SOURCES
  // The model's forward metrics of one half-iteration, read through a subclass
  class esd_siso_probe extends stn_siso_model;
    function new(int k, bit max_log);
      super.new(k, max_log, max_log ? 11 : 16);
    endfunction

    function void alpha_at(int stage, output int alpha[8]);
      for (int s = 0; s < 8; s++) alpha[s] = signed10(alpha_all[stage*8+s]);
    endfunction
  endclass

  // A noisy code block decoded half-iteration by half-iteration in the
  // model, with early state decision, and its extrinsic words kept in natural
  // order as the block keeps them
  class esd_siso_source;
    int            k;
    int            w;
    int            f1;
    int            f2;
    int            d0[];
    int            d1[];
    int            d2[];
    int            tail[2][6];
    int            x_ext[];
    bit            x_hard[];
    bit            x_flag[];
    esd_siso_probe probe;
    stn_rng        rng;

    // es_n0_db of 20 and above gives every channel value at +/-31
    function new(int k, real es_n0_db, bit max_log, longint unsigned seed);
      bit  c[];
      real sigma;
      this.k = k;
      w = k / LANES;
      f1 = stn_qpp_table::f1_for(k);
      f2 = stn_qpp_table::f2_for(k);
      rng = new(seed);
      c = new[k];
      foreach (c[i]) c[i] = 1'(rng.next32());
      stn_channel::encode(k, 0, f1, f2, c, d0, d1, d2);
      sigma = $sqrt(1.0 / (2.0 * $pow(10.0, es_n0_db / 10.0)));
      for (int i = 0; i < k + 4; i++) begin
        d0[i] = llr(d0[i], sigma);
        d1[i] = llr(d1[i], sigma);
        d2[i] = llr(d2[i], sigma);
      end
      for (int d = 0; d < 2; d++) begin
        for (int i = 0; i < 2; i++) begin
          tail[d][3*i] = d0[k+2*d+i];
          tail[d][3*i+1] = d1[k+2*d+i];
          tail[d][3*i+2] = d2[k+2*d+i];
        end
      end
      x_ext = new[k];
      x_hard = new[k];
      x_flag = new[k];
      probe = new(k, max_log);
    endfunction

    function int llr(int code_bit, real sigma);
      real y;
      int  value;
      y = (code_bit != 0 ? -1.0 : 1.0) + sigma * rng.gauss();
      value = int'(8.0 * y / (sigma * sigma));
      return (value > CH_MAX) ? CH_MAX : (value < -CH_MAX) ? -CH_MAX : value;
    endfunction

    // Natural position of stage j of decoder dec
    function int position(int dec, int j);
      return (dec == 0) ? j : stn_qpp_table::pi(k, f1, f2, j);
    endfunction

    // Half-iteration h (from 1), leaving its forward metrics in the probe
    function void run_half(int h, bit decide, bit first_decide, int thresh);
      int dec;
      int sys[];
      int par[];
      int apr[];
      bit hard_prev[];
      bit flag_prev[];
      int ext[];
      bit hard[];
      bit changed[];
      bit flag[];
      int pos;
      dec = (h - 1) % 2;
      sys = new[k];
      par = new[k];
      apr = new[k];
      hard_prev = new[k];
      flag_prev = new[k];
      for (int j = 0; j < k; j++) begin
        pos = position(dec, j);
        sys[j] = d0[pos];
        par[j] = (dec == 0) ? d1[j] : d2[j];
        apr[j] = x_ext[pos];
        hard_prev[j] = x_hard[pos];
        flag_prev[j] = x_flag[pos];
      end
      probe.half_iteration_esd(dec, h == 1, h <= 2, decide, first_decide, thresh, sys, par, apr,
                               hard_prev, flag_prev, tail[dec], ext, hard, changed, flag);
      for (int j = 0; j < k; j++) begin
        pos = position(dec, j);
        x_ext[pos] = ext[j];
        x_hard[pos] = hard[j];
        x_flag[pos] = flag[j];
      end
    endfunction
  endclass

  // Stored-alpha vectors along one random trellis path per job, the same in
  // every pass: every value in [-511, 0] with exactly one zero. The strong
  // share makes candidates, a tenth of them off the path so that the possible
  // set has to reject them, and some sit on the threshold or carry a second
  // zero.
  class esd_random_source;
    stn_rng rng;
    int     path[];

    // first_state >= 0 fixes the state of stage 0
    function new(longint unsigned seed, int w, int first_state = -1);
      rng  = new(seed);
      path = new[w];
      path[0] = (first_state >= 0) ? first_state : range(0, 7);
      for (int j = 1; j < w; j++) path[j] = 4 * range(0, 1) + (path[j-1] >> 1);
    endfunction

    function int range(int low, int high);
      return low + int'(rng.next32() % (high - low + 1));
    endfunction

    function void next_vector(int j, int threshold, int strong_percent, output int alpha[8]);
      int winner;
      int second;
      winner = (range(0, 99) < 90) ? path[j] : range(0, 7);
      for (int s = 0; s < 8; s++) alpha[s] = range(-511, -1);
      if (range(0, 99) < strong_percent) begin
        for (int s = 0; s < 8; s++) begin
          alpha[s] = (threshold < 511) ? range(-511, -threshold - 1) : -511;
        end
        second = range(0, 7);
        if (second != winner) begin
          case (range(0, 5))
            0: alpha[second] = -threshold;  // on the threshold, not a candidate
            1: alpha[second] = -threshold - 1;  // just below it
            2: alpha[second] = 0;  // a second zero, not a candidate
            default: ;
          endcase
        end
      end
      alpha[winner] = 0;
    endfunction
  endclass

  // EXPECTED PASS OF ONE ENGINE
  // Decided states of one segment for both decoders, and what one
  // half-iteration must show: decisions, vectors, decided bits and the
  // decided-state memory accesses. The per-stage rules come from the
  // reference model, and the order of the stages and the memory rules from
  // the decoder note.
  class esd_segment_ref;
    int w;
    int words;
    bit origin;  // engine 0, stage 0 is the known start state
    int state[2][];  // D_j per decoder, -1 undecided
    bit started[2];  // the decoder's first half-iteration with decisions has run

    // inputs and result of the last pass
    int dec;
    int alpha[][8];
    int prev[];  // D_j at the start of the pass
    int accepted[];  // state accepted in this pass, -1 for none
    int cand[];  // candidate of the stage, -1 for none
    bit [7:0] possible[];
    int vector[][8];  // 10-bit, as the backward unit gets it
    int dbit[];  // decided bit of stage j, -1 for none
    bit skip[];  // the stage's forward metrics are neither written nor read
    int reads[$];  // word addresses, 384 dec + i
    int writes[$];
    bit [DSTATE_WORD_W-1:0] write_data[$];

    function new(int w, bit origin);
      this.w = w;
      this.origin = origin;
      words = (w + DSTATE_PER_WORD - 1) / DSTATE_PER_WORD;
      for (int d = 0; d < 2; d++) state[d] = new[w];
      new_job();
    endfunction

    function void new_job();
      for (int d = 0; d < 2; d++) begin
        started[d] = 1'b0;
        foreach (state[d][j]) state[d][j] = UNDECIDED;
      end
    endfunction

    function int at(int d, int j);
      return (j >= 0 && j < w) ? state[d][j] : UNDECIDED;
    endfunction

    // D_j after the pass, which is what the unit shows at stage j
    function int state_of(int j);
      return state[dec][j];
    endfunction

    // D_j as a neighbour behind the stage, with state 0 at stage 0 of engine 0
    function int behind(int d, int j);
      return (origin && j == 0) ? 0 : at(d, j);
    endfunction

    function int at_prev(int j);
      return (j >= 0 && j < w) ? prev[j] : UNDECIDED;
    endfunction

    // decide: the pass makes decisions, read: a later pass with decisions
    function void pass(int dec, bit decide, bit read, int thresh, input int alpha[][8]);
      int a[8];
      int v[8];
      bit first;
      bit gained[];
      int group[4];
      prev = new[w];
      accepted = new[w];
      cand = new[w];
      possible = new[w];
      vector = new[w];
      dbit = new[w];
      skip = new[w];
      reads.delete();
      writes.delete();
      write_data.delete();
      gained = new[words];

      this.dec = dec;
      this.alpha = alpha;

      // the first pass with decisions ignores the memory
      first = decide && !read;
      if (first) begin
        foreach (state[dec][j]) state[dec][j] = UNDECIDED;
        started[dec] = 1'b1;
      end
      foreach (prev[j]) prev[j] = state[dec][j];

      // a later pass reads the words written earlier in the job, which are
      // exactly the words that hold a decision
      if (decide && !first) begin
        for (int i = 0; i < words; i++) begin
          for (int n = 0; n < DSTATE_PER_WORD; n++) begin
            if (at(dec, DSTATE_PER_WORD * i + n) >= 0) begin
              reads.push_back(DSTATE_WORDS * dec + i);
              break;
            end
          end
        end
      end

      // forward order
      for (int j = 0; j < w; j++) begin
        a = alpha[j];
        accepted[j] = UNDECIDED;
        cand[j] = UNDECIDED;
        if (decide) begin
          possible[j] = stn_esd_model::possible(behind(dec, j - 2), behind(dec, j - 1),
                                                at_prev(j + 1), at_prev(j + 2));
        end else begin
          possible[j] = 8'hFF;
        end
        if (decide && prev[j] < 0 && j >= 2) begin
          cand[j] = stn_esd_model::candidate(a, thresh);
          if (cand[j] >= 0 && possible[j][cand[j]]) begin
            accepted[j] = cand[j];
            state[dec][j] = cand[j];
            gained[j/DSTATE_PER_WORD] = 1'b1;
          end
        end
        stn_esd_model::stored_vector(a, state[dec][j], possible[j], v);
        vector[j] = v;
        skip[j] = state[dec][j] >= 0;
      end

      // decided bits from the states at the end of the pass
      for (int j = 0; j < w; j++) begin
        dbit[j] = UNDECIDED;
        if (j + 1 < w && state[dec][j] >= 0 && state[dec][j+1] >= 0) begin
          dbit[j] = int'(stn_esd_model::decided_bit(state[dec][j], state[dec][j+1]));
        end
      end

      // every pass with decisions writes the words that gained one
      if (decide) begin
        for (int i = 0; i < words; i++) begin
          if (gained[i]) begin
            for (int n = 0; n < DSTATE_PER_WORD; n++) group[n] = at(dec, DSTATE_PER_WORD * i + n);
            writes.push_back(DSTATE_WORDS * dec + i);
            write_data.push_back(stn_esd_model::pack_word(group));
          end
        end
      end
    endfunction
  endclass

endpackage
