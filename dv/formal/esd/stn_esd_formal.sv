// Formal harness that drives one stn_esd through any legal sequence of passes at a small W.
module stn_esd_formal
  import stn_pkg::*;
#(
    parameter  int unsigned SEG           = 10,  // W of every pass
    parameter  bit          CHECK_DECIDE  = 1'b1,
    parameter  bit          CHECK_VECTOR  = 1'b1,
    parameter  bit          CHECK_RECORD  = 1'b1,
    parameter  bit          HELPERS       = 1'b1,  // invariants for the induction step
    localparam int unsigned RECORD_ADDR_W = $clog2(2 * WIN_LEN),
    localparam int unsigned COUNT_W       = 8
) (
    input logic                     i_clk,
    input logic                     i_reset_request,  // reset in any later cycle
    input logic                     i_flush_request,
    input logic                     i_start_request,
    input logic                     i_stream_request,  // first stage of the stream, once allowed
    input logic                     i_dec,
    input logic [ ESD_THRESH_W-1:0] i_thresh,
    input logic                     i_decide,
    input logic                     i_read,
    input logic                     i_origin,
    input metric_vec_t              i_alpha,
    input logic [RECORD_ADDR_W-1:0] i_bwd_addr,
    input logic [RECORD_ADDR_W-1:0] i_bit_addr
);

  // Initial values are allowed here because the harness is never synthesized
  logic [COUNT_W-1:0] cycle_r = '0;
  logic               rst_n;
  logic               flush;
  logic               start;
  logic               read;
  logic               fwd_valid;
  logic               pending_r = 1'b0;  // started, stream not finished
  logic               streaming_r = 1'b0;
  logic [COUNT_W-1:0] since_start_r = '0;
  logic [  SEG_W-1:0] stage_r = '0;
  logic               write_pending_r = 1'b0;
  logic [        1:0] first_pass_r = '0;  // decoder had its first decision pass in this job
  logic               legal_alpha;

  logic               fwd_write;
  metric_vec_t        fwd_alpha;
  logic               fwd_decided;
  logic               fwd_accept;
  logic [STATE_W-1:0] fwd_state;
  logic               bwd_decided;
  logic [STATE_W-1:0] bwd_state;
  logic               bit_valid;
  logic               bit_value;
  logic               acc_rd;
  logic               acc_wr;

  // ENGINE POSITION
  // The unit is either engine 0 or another one for the whole trace
  logic               origin_r = 1'b0;

  always_ff @(posedge i_clk) begin
    origin_r <= i_origin;
  end

  always_comb begin
    if (cycle_r != '0) begin
      assume (i_origin == origin_r);
    end
  end

  // SEQUENCE
  // Reset in cycle 0 and whenever requested. A pass starts only when no
  // stream or word write is pending, and reads the memory only after the
  // decoder's first decision pass of the job.
  assign rst_n = cycle_r != '0 && !i_reset_request;
  assign flush = rst_n && i_flush_request;
  assign read = i_read && i_decide && first_pass_r[i_dec];
  assign start = rst_n && !flush && i_start_request && !pending_r && !write_pending_r;
  assign fwd_valid = rst_n && !flush && pending_r &&
      (streaming_r || (since_start_r >= COUNT_W'(3) && i_stream_request));

  always_ff @(posedge i_clk) begin
    if (cycle_r != '1) begin
      cycle_r <= cycle_r + 1'b1;
    end
    write_pending_r <= fwd_valid && stage_r == SEG_W'(SEG - 1);
    if (!rst_n || flush) begin
      pending_r <= 1'b0;
      streaming_r <= 1'b0;
      first_pass_r <= '0;
      write_pending_r <= 1'b0;
    end else if (start) begin
      pending_r <= 1'b1;
      streaming_r <= 1'b0;
      since_start_r <= '0;
      stage_r <= '0;
      if (i_decide && !read) begin
        first_pass_r[i_dec] <= 1'b1;
      end
    end else if (pending_r) begin
      if (since_start_r != '1) begin
        since_start_r <= since_start_r + 1'b1;
      end
      if (fwd_valid) begin
        streaming_r <= 1'b1;
        stage_r <= stage_r + 1'b1;
        if (stage_r == SEG_W'(SEG - 1)) begin
          pending_r <= 1'b0;
          streaming_r <= 1'b0;
        end
      end
    end
  end

  // Stored-alpha rule: every state in [-511, 0] and at least one zero
  always_comb begin
    logic any_zero;
    legal_alpha = 1'b1;
    any_zero = 1'b0;
    for (int s = 0; s < STATES; s++) begin
      if (i_alpha[s] == '0) begin
        any_zero = 1'b1;
      end else if (!i_alpha[s][MET_W-1] || i_alpha[s] == {1'b1, {(MET_W - 1) {1'b0}}}) begin
        legal_alpha = 1'b0;
      end
    end
    legal_alpha = legal_alpha && any_zero;
  end

  // Record reads stay within the stages a pass writes, plus two never written
  always_comb begin
    if (fwd_valid) begin
      assume (legal_alpha);
    end
    assume (int'(i_bwd_addr) < SEG + 2 && int'(i_bit_addr) < SEG + 2);
  end

  // UNIT UNDER PROOF
  stn_esd u_esd (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .i_start         (start),
      .i_dec           (i_dec),
      .i_seg_len       (SEG_W'(SEG)),
      .i_thresh        (i_thresh),
      .i_decide        (i_decide),
      .i_read          (read),
      .i_origin        (i_origin),
      .i_fwd_valid     (fwd_valid),
      .i_fwd_alpha     (i_alpha),
      .o_fwd_write     (fwd_write),
      .o_fwd_alpha     (fwd_alpha),
      .o_fwd_decided   (fwd_decided),
      .o_fwd_accept    (fwd_accept),
      .o_fwd_state     (fwd_state),
      .i_bwd_addr      (i_bwd_addr),
      .o_bwd_decided   (bwd_decided),
      .o_bwd_state     (bwd_state),
      .i_bit_addr      (i_bit_addr),
      .o_bit_valid     (bit_valid),
      .o_bit           (bit_value),
      .o_acc_decided_rd(acc_rd),
      .o_acc_decided_wr(acc_wr)
  );

  // PROPERTIES
  stn_esd_props #(
      .SEG_CAP     (SEG),
      .CHECK_DECIDE(CHECK_DECIDE),
      .CHECK_VECTOR(CHECK_VECTOR),
      .CHECK_RECORD(CHECK_RECORD)
  ) u_props (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .i_start         (start),
      .i_dec           (i_dec),
      .i_seg_len       (SEG_W'(SEG)),
      .i_thresh        (i_thresh),
      .i_decide        (i_decide),
      .i_read          (read),
      .i_origin        (i_origin),
      .i_fwd_valid     (fwd_valid),
      .i_fwd_alpha     (i_alpha),
      .o_fwd_write     (fwd_write),
      .o_fwd_alpha     (fwd_alpha),
      .o_fwd_decided   (fwd_decided),
      .o_fwd_accept    (fwd_accept),
      .o_fwd_state     (fwd_state),
      .i_bwd_addr      (i_bwd_addr),
      .o_bwd_decided   (bwd_decided),
      .o_bwd_state     (bwd_state),
      .i_bit_addr      (i_bit_addr),
      .o_bit_valid     (bit_valid),
      .o_bit           (bit_value),
      .o_acc_decided_rd(acc_rd),
      .o_acc_decided_wr(acc_wr)
  );

  // PASS-START SNAPSHOT
  // Decisions of the pass decoder when the pass started, which the read-ahead
  // must deliver. A first decision pass starts from none.
  logic [SEG-1:0]     snap_decided_r;
  logic [STATE_W-1:0] snap_state_r   [SEG];

  always_ff @(posedge i_clk) begin
    if (start) begin
      for (int m = 0; m < SEG; m++) begin
        snap_decided_r[m] <= u_props.shadow_decided_r[i_dec][m] && !(i_decide && !read);
        snap_state_r[m]   <= u_props.shadow_state_r[i_dec][m];
      end
    end
  end

  // INDUCTION INVARIANTS
  // These tie the unit's registers, its memory and the checker's shadow to
  // the position in the pass, so that the induction step starts only from
  // states the unit can reach. They follow the unit's read-ahead and write
  // schedule and are written for any W, but proved only at the W of the tasks.
  if (HELPERS) begin : g_helpers
    localparam int unsigned WORDS = (SEG + DSTATE_PER_WORD - 1) / DSTATE_PER_WORD;

    function automatic logic [DSTATE_WORD_W-1:0] entry(input logic decided,
                                                       input logic [STATE_W-1:0] state);
      return decided ? {1'b1, state} : '0;
    endfunction

    function automatic logic [STATES-1:0] forward_one(input logic [STATE_W-1:0] state);
      logic [STATES-1:0] set;
      set = '0;
      set[{1'b0, state[2:1]}] = 1'b1;
      set[{1'b1, state[2:1]}] = 1'b1;
      return set;
    endfunction

    logic                     pass_dec;
    logic                     in_pass;  // pass running or its last write pending
    logic                     decide_pass;
    logic                     read_pass;
    logic [4*WORDS-1:0]       view_decided;  // decisions as the stream reports them
    logic [4*WORDS-1:0]       fresh;  // accepted in this pass
    logic [4*WORDS-1:0]       snap_pad;
    logic [4*WORDS-1:0]       shadow_pad     [2];
    logic [WORDS-1:0]         gained;
    logic [WORDS-1:0]         word_ended;  // used flag updated
    logic [WORDS-1:0]         word_landed;  // memory word updated
    logic                     write_cycle;
    int unsigned              write_word;
    int unsigned              capture_word;
    int unsigned              reads_done;
    int unsigned              writes_done;
    int unsigned              snap_used_words;

    always_comb begin
      pass_dec = u_props.dec_r;
      in_pass = u_props.pass_valid_r && (pending_r || write_pending_r);
      decide_pass = u_props.pass_valid_r && u_props.decide_r;
      read_pass = decide_pass && u_props.read_r;
      view_decided = '0;
      fresh = '0;
      snap_pad = '0;
      shadow_pad[0] = '0;
      shadow_pad[1] = '0;
      for (int m = 0; m < SEG; m++) begin
        view_decided[m] = decide_pass && u_props.shadow_decided_r[pass_dec][m];
        fresh[m] = view_decided[m] && !snap_decided_r[m];
        snap_pad[m] = snap_decided_r[m];
        shadow_pad[0][m] = u_props.shadow_decided_r[0][m];
        shadow_pad[1][m] = u_props.shadow_decided_r[1][m];
      end
      gained = '0;
      for (int m = 0; m < SEG; m++) begin
        if (fresh[m]) gained[m/DSTATE_PER_WORD] = 1'b1;
      end
      // word i ends at stage e, its used flag is set in cycle f_e + 1 and
      // the memory written then, so it holds the word from f_e + 2 on
      for (int i = 0; i < WORDS; i++) begin
        int unsigned last;
        last = (4 * i + 3 < SEG) ? 4 * i + 3 : SEG - 1;
        word_ended[i] = !pending_r || int'(stage_r) >= last + 1;
        word_landed[i] = !pending_r ? !write_pending_r || last + 2 <= SEG :
                                      int'(stage_r) >= last + 2;
      end
      write_cycle = (pending_r && stage_r != '0 && stage_r[1:0] == 2'd0) || write_pending_r;
      write_word = write_pending_r ? (SEG - 1) / DSTATE_PER_WORD : int'(stage_r >> 2) - 1;
      capture_word = streaming_r ? int'(stage_r + SEG_W'(6)) >> 2 : int'(since_start_r) - 1;

      // words 0 and 1 are read in the two cycles after the start, word
      // i >= 2 with stage 4i - 7
      snap_used_words = 0;
      reads_done = 0;
      writes_done = 0;
      for (int i = 0; i < WORDS; i++) begin
        logic used;
        used = |snap_pad[4*i+:DSTATE_PER_WORD];
        if (used) snap_used_words++;
        if (used && (i < 2 ? !pending_r || streaming_r || int'(since_start_r) >= i + 1 :
                             !pending_r || int'(stage_r) >= 4 * i - 6)) begin
          reads_done++;
        end
        if (gained[i] && word_landed[i]) writes_done++;
      end
    end

    // Cycle 0 is the first reset cycle, before which nothing is known
    always_comb begin
      if (cycle_r != '0) begin
        // harness
        assert (!streaming_r || pending_r);
        assert (!pending_r || int'(stage_r) < SEG);
        assert (streaming_r == (pending_r && stage_r != '0));
        assert (!write_pending_r || !pending_r);
        assert (first_pass_r == u_props.shadow_valid_r);
        assert (!pending_r || u_props.pass_valid_r);
        assert (u_props.streaming_r == pending_r);
        assert (!pending_r || u_props.stage_r == stage_r);
        assert (u_props.pass_whole_r == (u_props.pass_valid_r && !pending_r));
        assert (!u_props.pass_valid_r || u_props.origin_r == origin_r);
        assert (!u_props.pass_valid_r || u_props.seg_len_r == SEG_W'(SEG));
        assert (!u_props.read_r || !u_props.pass_valid_r ||
                (u_props.decide_r && u_props.shadow_valid_r[u_props.dec_r]));
        for (int d = 0; d < 2; d++) begin
          assert (!u_props.shadow_valid_r[d] || u_props.shadow_len_r[d] == SEG_W'(SEG));
        end

        // unit control against the harness
        assert (u_esd.running_r == pending_r);
        assert (!pending_r || u_esd.stage_r == stage_r);
        assert (!(pending_r || write_pending_r) || u_esd.seg_len_r == SEG_W'(SEG));
        if (u_props.pass_valid_r) begin
          assert (u_esd.dec_r == u_props.dec_r);
          assert (u_esd.thresh_r == u_props.thresh_r);
          assert (u_esd.decide_r == u_props.decide_r);
          assert (u_esd.read_r == u_props.read_r);
          assert (u_esd.origin_r == (origin_r && u_props.decide_r));
        end
        assert (u_esd.early_rd_r[0] == (pending_r && !streaming_r && since_start_r == '0 &&
                                        u_esd.read_r));
        assert (u_esd.early_rd_r[1] == (pending_r && !streaming_r && since_start_r == COUNT_W'(1) &&
                                        u_esd.read_r));

        // read-ahead
        assert (u_esd.capture_r == (pending_r && u_esd.read_r &&
            ((!streaming_r && (since_start_r == COUNT_W'(1) || since_start_r == COUNT_W'(2))) ||
             (streaming_r && stage_r[1:0] == 2'd2 && capture_word < WORDS))));
        if (u_esd.capture_r) begin
          assert (u_esd.capture_slot_r == 2'(capture_word));
          assert (u_esd.capture_used_r == |snap_pad[4*capture_word+:DSTATE_PER_WORD]);
        end
        if (u_esd.capture_r && u_esd.capture_used_r) begin
          for (int n = 0; n < DSTATE_PER_WORD; n++) begin
            if (4 * capture_word + n < SEG) begin
              assert (u_esd.ram_rdata[4*n+:4] ==
                      entry(snap_decided_r[4*capture_word+n], snap_state_r[4*capture_word+n]));
            end else begin
              assert (u_esd.ram_rdata[4*n+:4] == '0);
            end
          end
        end

        // slot k holds the latest word i = k mod 4 that has been captured
        if (pending_r && u_esd.read_r) begin
          for (int i = 0; i < WORDS; i++) begin
            logic here;
            here = i < 2 ? streaming_r || int'(since_start_r) >= i + 2 :
                           streaming_r && int'(stage_r) >= 4 * i - 5;
            if (i + 4 < WORDS) begin
              here = here && !(streaming_r && int'(stage_r) >= 4 * i + 11);
            end
            if (here) begin
              for (int n = 0; n < DSTATE_PER_WORD; n++) begin
                if (4 * i + n < SEG) begin
                  assert (u_esd.slot_r[i%4][4*n+:4] ==
                          entry(snap_decided_r[4*i+n], snap_state_r[4*i+n]));
                end else begin
                  assert (u_esd.slot_r[i%4][4*n+:4] == '0);
                end
              end
            end
          end
        end

        // snapshot against the shadow
        if (pending_r && decide_pass) begin
          for (int m = 0; m < SEG; m++) begin
            if (snap_decided_r[m] || m >= int'(stage_r)) begin
              assert (u_props.shadow_decided_r[pass_dec][m] == snap_decided_r[m]);
              assert (!snap_decided_r[m] || u_props.shadow_state_r[pass_dec][m] == snap_state_r[m]);
            end
          end
          assert (!read_pass || u_esd.read_r);
        end
        if (pending_r && decide_pass && !u_props.read_r) begin
          assert (snap_decided_r == '0);
        end

        // this pass's view of the stages behind
        if (pending_r) begin
          if (stage_r == '0) begin
            assert (!u_esd.new1_valid_r && !u_esd.new2_valid_r);
            assert (!u_esd.prev_decided_r && !u_esd.prev2_decided_r);
            assert (!u_props.last1_decided_r && !u_props.last2_decided_r);
          end else begin
            assert (u_esd.new1_valid_r == fresh[stage_r-1]);
            assert (!u_esd.new1_valid_r ||
                    u_esd.new1_state_r == u_props.shadow_state_r[pass_dec][stage_r-1]);
            assert (u_esd.prev_decided_r == view_decided[stage_r-1]);
            assert (!u_esd.prev_decided_r ||
                    u_esd.prev_state_r == u_props.shadow_state_r[pass_dec][stage_r-1]);
            if (stage_r == SEG_W'(1) && origin_r && decide_pass) begin
              assert (u_props.last1_decided_r && u_props.last1_state_r == '0);
            end else begin
              assert (u_props.last1_decided_r == view_decided[stage_r-1]);
              assert (!u_props.last1_decided_r ||
                      u_props.last1_state_r == u_props.shadow_state_r[pass_dec][stage_r-1]);
            end
            if (stage_r == SEG_W'(1)) begin
              assert (!u_esd.new2_valid_r && !u_esd.prev2_decided_r && !u_props.last2_decided_r);
            end else begin
              assert (u_esd.new2_valid_r == fresh[stage_r-2]);
              assert (!u_esd.new2_valid_r ||
                      u_esd.new2_r1_r == u_props.shadow_state_r[pass_dec][stage_r-2][2]);
              assert (u_esd.prev2_decided_r == view_decided[stage_r-2]);
              assert (!u_esd.prev2_decided_r ||
                      u_esd.prev2_r1_r == u_props.shadow_state_r[pass_dec][stage_r-2][2]);
              if (stage_r == SEG_W'(2) && origin_r && decide_pass) begin
                assert (u_props.last2_decided_r && u_props.last2_state_r == '0);
              end else begin
                assert (u_props.last2_decided_r == view_decided[stage_r-2]);
                assert (!u_props.last2_decided_r ||
                        u_props.last2_state_r == u_props.shadow_state_r[pass_dec][stage_r-2]);
              end
            end
          end
        end

        // word assembly and the pending write
        if (pending_r && stage_r[1:0] != 2'd0) begin
          for (int n = 0; n < DSTATE_PER_WORD; n++) begin
            if (n < int'(stage_r[1:0])) begin
              assert (u_esd.word_acc_r[4*n+:4] ==
                      entry(view_decided[4*(stage_r>>2)+n],
                            u_props.shadow_state_r[pass_dec][4*(stage_r>>2)+n]));
            end else begin
              assert (u_esd.word_acc_r[4*n+:4] == '0);
            end
          end
          assert (u_esd.gained_r == (fresh[4*(stage_r>>2)+:DSTATE_PER_WORD] != '0));
        end
        assert (u_esd.wr_pending_r ==
                (in_pass && write_cycle && decide_pass && gained[write_word]));
        if (u_esd.wr_pending_r) begin
          assert (u_esd.wr_addr_r == (pass_dec ?
              DSTATE_ADDR_W'(DSTATE_WORDS) + DSTATE_ADDR_W'(write_word) :
              DSTATE_ADDR_W'(write_word)));
          for (int n = 0; n < DSTATE_PER_WORD; n++) begin
            if (4 * write_word + n < SEG) begin
              assert (u_esd.wr_data_r[4*n+:4] ==
                      entry(view_decided[4*write_word+n],
                            u_props.shadow_state_r[pass_dec][4*write_word+n]));
            end else begin
              assert (u_esd.wr_data_r[4*n+:4] == '0);
            end
          end
        end

        // used flags and memory words of every decoder that holds decisions
        for (int d = 0; d < 2; d++) begin
          if (u_props.shadow_valid_r[d]) begin
            for (int i = 0; i < WORDS; i++) begin
              logic current;
              logic from_snap_used;
              logic from_snap_word;
              logic [DSTATE_WORD_W-1:0] word_ref;
              logic word_has;
              current = in_pass && decide_pass && pass_dec == 1'(d);
              from_snap_used = current && !word_ended[i];
              from_snap_word = current && !word_landed[i];
              word_ref = '0;
              word_has = 1'b0;
              for (int n = 0; n < DSTATE_PER_WORD; n++) begin
                if (4 * i + n < SEG) begin
                  if (from_snap_word) begin
                    word_ref[4*n+:4] = entry(snap_decided_r[4*i+n], snap_state_r[4*i+n]);
                    word_has = word_has || snap_decided_r[4*i+n];
                  end else begin
                    word_ref[4*n+:4] = entry(u_props.shadow_decided_r[d][4*i+n],
                                             u_props.shadow_state_r[d][4*i+n]);
                    word_has = word_has || u_props.shadow_decided_r[d][4*i+n];
                  end
                end
              end
              assert (u_esd.used_r[d][i] == (from_snap_used ?
                  |snap_pad[4*i+:DSTATE_PER_WORD] : |shadow_pad[d][4*i+:DSTATE_PER_WORD]));
              assert (u_props.shadow_word_used_r[d][i] == |shadow_pad[d][4*i+:DSTATE_PER_WORD]);
              if (word_has) begin
                assert (u_esd.u_dstate_ram.memory_r[WORDS*d+i] == word_ref);
              end
            end

            // decisions of the job are consistent among themselves
            for (int m = 0; m < SEG; m++) begin
              if (u_props.shadow_decided_r[d][m]) begin
                assert (m >= 2);
                if (m + 1 < SEG && u_props.shadow_decided_r[d][m+1]) begin
                  assert (forward_one(u_props.shadow_state_r[d][m])
                          [u_props.shadow_state_r[d][m+1]]);
                end
                if (m + 2 < SEG && u_props.shadow_decided_r[d][m+2]) begin
                  assert (u_props.shadow_state_r[d][m+2][0] == u_props.shadow_state_r[d][m][2]);
                end
              end
            end
            if (origin_r && u_props.shadow_decided_r[d][2]) begin
              assert (!u_props.shadow_state_r[d][2][0]);
            end
          end
        end

        // access counts of the pass
        if (u_props.pass_valid_r) begin
          assert (int'(u_props.reads_expected_r) == (u_props.read_r ? snap_used_words : 0));
          assert (int'(u_props.reads_r) == (u_props.read_r ? reads_done : 0));
          assert (int'(u_props.writes_r) == (u_props.decide_r ? writes_done : 0));
          assert (u_props.gained_r[WORDS-1:0] == (u_props.decide_r ? gained : '0));
        end

        // stage record
        for (int a = 0; a < 2 * WIN_LEN; a++) begin
          if (a >= SEG) begin
            assert (!u_props.record_valid_r[a]);
          end else if (u_props.record_valid_r[a]) begin
            assert (u_esd.record_decided_r[a] == u_props.record_decided_r[a]);
            assert (!u_props.record_decided_r[a] ||
                    u_esd.record_state_r[a] == u_props.record_state_r[a]);
            assert (u_esd.record_bit_valid_r[a] == (u_props.record_bit_known_r[a] &&
                u_props.record_decided_r[a] && u_props.record_next_decided_r[a]));
            if (u_props.record_bit_known_r[a] && u_props.record_decided_r[a] &&
                u_props.record_next_decided_r[a]) begin
              assert (forward_one(u_props.record_state_r[a])[u_props.record_next_state_r[a]]);
              assert (u_esd.record_bit_r[a] == (u_props.record_next_state_r[a][2] ^
                  u_props.record_state_r[a][1] ^ u_props.record_state_r[a][0]));
            end
          end
        end
      end
    end
  end

  // COVER
  // A later pass accepts a stage right after one decided in an earlier pass,
  // and a decided bit is read back from the record
  logic               read_pass_r = 1'b0;
  logic               old_neighbour_r = 1'b0;
  logic               later_accept_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (start) begin
      read_pass_r <= read;
    end
    old_neighbour_r <= rst_n && fwd_valid && fwd_decided && !fwd_accept && read_pass_r;
    if (!rst_n || flush) begin
      later_accept_r <= 1'b0;
    end else if (fwd_valid && fwd_accept && old_neighbour_r) begin
      later_accept_r <= 1'b1;
    end
  end

  // Engine 0 rejects a stage-2 candidate that state 0 cannot reach, and
  // accepts one that it can
  logic origin_reject;
  logic origin_accept;

  assign origin_reject = fwd_valid && origin_r && stage_r == SEG_W'(2) && u_props.decide_r &&
      u_props.candidate && u_props.candidate_state[0] && !fwd_accept;
  assign origin_accept = fwd_valid && origin_r && stage_r == SEG_W'(2) && fwd_accept;

  always_comb begin
    if (rst_n) begin
      cover (later_accept_r && bit_valid);
      cover (origin_reject);
      cover (origin_accept);
    end
  end

endmodule
