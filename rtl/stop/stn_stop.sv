// Hard-decision buffers, CRC sweep, stop rules and decoded-bit read-out.
module stn_stop
  import stn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // HARD-DECISION WRITES
    input logic                         i_hd_valid,
    input logic                         i_hd_buf,
    input logic [ROW_W-1:0]             i_hd_row,
    input logic [LANES-1:0][BANK_W-1:0] i_hd_bank,
    input logic [LANES-1:0]             i_hd_bit,
    input logic [LANES-1:0]             i_hd_changed,

    // OWNERSHIP
    output logic [1:0] o_buf_free,
    input  logic       i_alloc,
    input  logic       i_alloc_buf,
    input  logic       i_abort_done,
    input  logic       i_abort_buf,

    // END OF A HALF-ITERATION AND THE JOB'S RULES
    input logic                 i_hi_done,
    input logic                 i_hi_buf,
    input logic [   HALF_W-1:0] i_hi_h,
    input logic [      K_W-1:0] i_k,
    input logic [      K_W-1:0] i_f,
    input logic [CRC_LEN_W-1:0] i_crc_len,
    input logic [  CRC_MAX-1:0] i_crc_poly,
    input logic                 i_crc_stop,
    input logic [   SIGN_W-1:0] i_sign_count,
    input logic [   ITER_W-1:0] i_iter_limit,

    // VERDICTS, ONE PER HALF-ITERATION IN ORDER
    output logic                      o_verdict_valid,
    output logic         [HALF_W-1:0] o_verdict_h,
    output logic                      o_verdict_buf,
    output stop_reason_e              o_verdict_stop,
    output crc_result_e               o_verdict_crc,
    output logic                      o_sign_due,       // the half-iteration now done ends by sign

    // DECODED-BIT OUTPUT
    input  logic                  i_out_start,
    input  logic                  i_out_buf,
    input  logic [       K_W-1:0] i_out_k,
    input  logic [       K_W-1:0] i_out_f,
    output logic                  o_out_valid,
    input  logic                  i_out_ready,
    output logic [AXI_DATA_W-1:0] o_out_data,
    output logic                  o_out_last,
    output logic                  o_out_done,

    // WRAPPER ENABLES FOR THE ACCESS COUNTERS
    output logic [LANES-1:0] o_acc_hard_wr,
    output logic             o_acc_sweep_rd,
    output logic             o_acc_out_rd
);

  localparam int unsigned WORD_BITS = 32;
  localparam int unsigned WORDS = SEG_MAX / WORD_BITS;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned OFFSET_W = $clog2(WORD_BITS);
  localparam int unsigned COUNT_W = OFFSET_W + 1;

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_WRITE,
    BUF_SWEEP,
    BUF_OUTPUT
  } buf_state_e;

  // One finished half-iteration waiting for or in its sweep
  typedef struct packed {
    logic                 buffer;
    logic [HALF_W-1:0]    h;
    logic                 changed;
    logic [K_W-1:0]       k;
    logic [K_W-1:0]       f;
    logic [CRC_LEN_W-1:0] crc_len;
    logic [CRC_MAX-1:0]   crc_poly;
    logic                 crc_stop;
    logic [SIGN_W-1:0]    sign_count;
    logic [ITER_W-1:0]    iter_limit;
  } pending_t;

  buf_state_e [1:0] buf_state_r;
  buf_state_e [1:0] buf_state_nxt;
  logic [1:0] changed_r;

  pending_t [1:0] queue_r;
  logic [1:0] queue_valid_r;
  pending_t head;

  // ---------------------------------------------------------------
  // HARD-DECISION WRITE PIPELINE
  logic hd_valid_r;
  logic hd_buf_r;
  logic [ROW_W-1:0] hd_row_r;
  logic [LANES-1:0] bank_write;
  logic [LANES-1:0] bank_bit;

  always_comb begin
    bank_write = '0;
    bank_bit   = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      bank_write[i_hd_bank[lane]] = 1'b1;
      bank_bit[i_hd_bank[lane]]   = i_hd_bit[lane];
    end
  end

  logic [LANES-1:0] bank_write_r;
  logic [LANES-1:0] bank_bit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hd_valid_r <= 1'b0;
    end else begin
      hd_valid_r <= i_hd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hd_valid) begin
      hd_buf_r     <= i_hd_buf;
      hd_row_r     <= i_hd_row;
      bank_write_r <= bank_write;
      bank_bit_r   <= bank_bit;
    end
  end

  // ---------------------------------------------------------------
  // READERS: CRC SWEEP AND OUTPUT
  logic sweep_start;
  logic sweep_busy;
  logic sweep_buf_r;
  logic sweep_active_r;
  logic sweep_rd;
  logic [BANK_W-1:0] sweep_rd_bank;
  logic [WORD_W-1:0] sweep_rd_word;
  logic [WORD_BITS-1:0] sweep_rdata;
  logic sweep_chunk_valid;
  logic sweep_chunk_ready;
  logic [WORD_BITS-1:0] sweep_chunk_data;
  logic [COUNT_W-1:0] sweep_chunk_count;
  logic sweep_chunk_last;
  logic crc_done;
  logic crc_pass;

  logic out_busy;
  logic out_buf_r;
  logic out_active_r;
  logic out_rd;
  logic [BANK_W-1:0] out_rd_bank;
  logic [WORD_W-1:0] out_rd_word;
  logic [WORD_BITS-1:0] out_rdata;
  logic out_chunk_valid;
  logic out_chunk_ready;
  logic [WORD_BITS-1:0] out_chunk_data;
  logic [COUNT_W-1:0] out_chunk_count;
  logic out_chunk_last;
  logic out_last_taken;

  stn_stop_reader #(
      .WORD_BITS(WORD_BITS),
      .WORDS    (WORDS)
  ) u_sweep_reader (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (sweep_start),
      .i_k          (head.k),
      .i_f          (head.f),
      .o_busy       (sweep_busy),
      .o_rd         (sweep_rd),
      .o_rd_bank    (sweep_rd_bank),
      .o_rd_word    (sweep_rd_word),
      .i_rdata      (sweep_rdata),
      .o_chunk_valid(sweep_chunk_valid),
      .i_chunk_ready(sweep_chunk_ready),
      .o_chunk_data (sweep_chunk_data),
      .o_chunk_count(sweep_chunk_count),
      .o_chunk_last (sweep_chunk_last)
  );

  stn_stop_crc #(
      .CHUNK_BITS(WORD_BITS)
  ) u_crc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (sweep_start),
      .i_len        (head.crc_len),
      .i_poly       (head.crc_poly),
      .i_chunk_valid(sweep_chunk_valid),
      .o_chunk_ready(sweep_chunk_ready),
      .i_chunk_data (sweep_chunk_data),
      .i_chunk_count(sweep_chunk_count),
      .i_chunk_last (sweep_chunk_last),
      .o_done       (crc_done),
      .o_pass       (crc_pass)
  );

  stn_stop_reader #(
      .WORD_BITS(WORD_BITS),
      .WORDS    (WORDS)
  ) u_out_reader (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_out_start),
      .i_k          (i_out_k),
      .i_f          (i_out_f),
      .o_busy       (out_busy),
      .o_rd         (out_rd),
      .o_rd_bank    (out_rd_bank),
      .o_rd_word    (out_rd_word),
      .i_rdata      (out_rdata),
      .o_chunk_valid(out_chunk_valid),
      .i_chunk_ready(out_chunk_ready),
      .o_chunk_data (out_chunk_data),
      .o_chunk_count(out_chunk_count),
      .o_chunk_last (out_chunk_last)
  );

  stn_stop_packer #(
      .CHUNK_BITS(WORD_BITS)
  ) u_packer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_chunk_valid(out_chunk_valid),
      .o_chunk_ready(out_chunk_ready),
      .i_chunk_data (out_chunk_data),
      .i_chunk_count(out_chunk_count),
      .i_chunk_last (out_chunk_last),
      .o_beat_valid (o_out_valid),
      .i_beat_ready (i_out_ready),
      .o_beat_data  (o_out_data),
      .o_beat_last  (o_out_last)
  );

  assign out_last_taken = o_out_valid && i_out_ready && o_out_last;

  // ---------------------------------------------------------------
  // BUFFER MEMORIES
  // Ownership keeps one user per buffer, so each bank needs a single port
  logic [1:0][LANES-1:0][WORD_BITS-1:0] rdata;
  logic [1:0][LANES-1:0] wr_en;
  logic [1:0][LANES-1:0] sweep_rd_en;
  logic [1:0][LANES-1:0] out_rd_en;

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    logic sweep_here;
    logic out_here;

    assign sweep_here = sweep_active_r && (sweep_buf_r == 1'(b));
    assign out_here   = out_active_r && (out_buf_r == 1'(b));

    for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
      logic rd;
      logic wr;
      logic sweep_hit;
      logic out_hit;
      logic [WORD_W-1:0] addr;
      logic [WORD_BITS-1:0] wmask;

      // no access while in reset, when the request flops are not yet cleared
      assign wr = i_rst_n && hd_valid_r && (hd_buf_r == 1'(b)) && bank_write_r[bank];
      assign sweep_hit = i_rst_n && sweep_here && sweep_rd && (sweep_rd_bank == BANK_W'(bank));
      assign out_hit = i_rst_n && out_here && out_rd && (out_rd_bank == BANK_W'(bank));
      assign rd = sweep_hit || out_hit;
      assign wr_en[b][bank] = wr;
      assign sweep_rd_en[b][bank] = sweep_hit;
      assign out_rd_en[b][bank] = out_hit;
      assign addr = wr ? WORD_W'(hd_row_r >> OFFSET_W) : sweep_here ? sweep_rd_word : out_rd_word;
      assign wmask = WORD_BITS'(1) << hd_row_r[OFFSET_W-1:0];

      stn_ram_1p #(
          .DEPTH(WORDS),
          .WIDTH(WORD_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rd   (rd),
          .i_wr   (wr),
          .i_addr (addr),
          .i_wdata({WORD_BITS{bank_bit_r[bank]}}),
          .i_wmask(wmask),
          .o_rdata(rdata[b][bank])
      );
    end
  end

  // Read data returns one cycle after the request, from the bank then addressed
  logic [BANK_W-1:0] sweep_bank_r;
  logic [BANK_W-1:0] out_bank_r;

  always_ff @(posedge i_clk) begin
    if (sweep_rd) begin
      sweep_bank_r <= sweep_rd_bank;
    end
    if (out_rd) begin
      out_bank_r <= out_rd_bank;
    end
  end

  assign sweep_rdata = rdata[sweep_buf_r][sweep_bank_r];
  assign out_rdata = rdata[out_buf_r][out_bank_r];

  // One buffer is written at a time, so the banks of both buffers share a strobe
  assign o_acc_hard_wr = wr_en[0] | wr_en[1];
  assign o_acc_sweep_rd = |sweep_rd_en;
  assign o_acc_out_rd = |out_rd_en;

  // ---------------------------------------------------------------
  // SWEEP QUEUE AND VERDICTS
  logic verdict;
  logic verdict_pass;
  logic head_even;
  logic sign_hit;
  logic [SIGN_W-1:0] stable_count_r;
  logic [SIGN_W-1:0] stable_count_nxt;
  logic previous_changed_r;
  stop_reason_e verdict_stop;
  crc_result_e verdict_crc;

  assign head = queue_r[0];
  assign head_even = !head.h[0];

  // A head without CRC gets its verdict at once, otherwise after its sweep
  assign sweep_start = queue_valid_r[0] && !sweep_active_r && !sweep_busy && (head.crc_len != '0);
  assign verdict = queue_valid_r[0] && ((head.crc_len == '0 && !sweep_active_r) || crc_done);
  assign verdict_pass = (head.crc_len != '0) && crc_pass;

  always_comb begin
    logic stable;
    stable = !previous_changed_r && !head.changed;
    stable_count_nxt = stable_count_r;
    if (head.h == HALF_W'(1)) begin
      stable_count_nxt = '0;
    end else if (head_even) begin
      stable_count_nxt = stable ? stable_count_r + 1'b1 : '0;
    end
    sign_hit = head_even && (head.sign_count != '0) && (stable_count_nxt >= head.sign_count);

    if (head.crc_stop && verdict_pass) begin
      verdict_stop = STOP_CRC;
    end else if (sign_hit) begin
      verdict_stop = STOP_SIGN;
    end else if (head.h == {head.iter_limit, 1'b0}) begin
      verdict_stop = STOP_LIMIT;
    end else begin
      verdict_stop = STOP_NONE;
    end

    if (head.crc_len == '0) begin
      verdict_crc = CRC_NOT_CHECKED;
    end else begin
      verdict_crc = verdict_pass ? CRC_PASS : CRC_FAIL;
    end
  end

  // SIGN RULE AHEAD OF THE VERDICT
  // When the previous half-iteration still waits for its verdict, its changed flag stands in
  // for the one the verdict will record. The CRC rule goes first at the verdict, but either
  // way the job ends, so the scheduler starts no successor.
  logic done_changed;
  logic due_previous_changed;
  logic [SIGN_W-1:0] due_count;
  logic due_known;

  assign done_changed = changed_r[i_hi_buf] || (i_hd_valid && i_hd_buf == i_hi_buf
                     && (|i_hd_changed)) || (i_hi_h == HALF_W'(1));
  assign due_previous_changed = queue_valid_r[0] ? queue_r[0].changed : previous_changed_r;
  assign due_count = (!due_previous_changed && !done_changed) ? stable_count_r + 1'b1 : '0;
  assign due_known = !queue_valid_r[1] && (!queue_valid_r[0] || queue_r[0].h == i_hi_h - 1'b1);
  assign o_sign_due = !i_hi_h[0] && (i_sign_count != '0) && due_known
                   && (due_count >= i_sign_count);

  // ---------------------------------------------------------------
  // OWNERSHIP
  always_comb begin
    buf_state_nxt = buf_state_r;

    if (i_alloc) begin
      buf_state_nxt[i_alloc_buf] = BUF_WRITE;
    end
    if (i_hi_done) begin
      buf_state_nxt[i_hi_buf] = BUF_SWEEP;
    end
    if (i_abort_done) begin
      buf_state_nxt[i_abort_buf] = BUF_FREE;
    end
    if (verdict) begin
      if (verdict_stop != STOP_NONE) begin
        buf_state_nxt[head.buffer] = BUF_OUTPUT;
        // a later finished half-iteration of the stopped job is dropped
        if (queue_valid_r[1]) begin
          buf_state_nxt[queue_r[1].buffer] = BUF_FREE;
        end
        if (i_hi_done) begin
          buf_state_nxt[i_hi_buf] = BUF_FREE;
        end
      end else begin
        buf_state_nxt[head.buffer] = BUF_FREE;
      end
    end
    if (out_last_taken) begin
      buf_state_nxt[out_buf_r] = BUF_FREE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_state_r        <= {BUF_FREE, BUF_FREE};
      changed_r          <= '0;
      queue_valid_r      <= '0;
      sweep_active_r     <= 1'b0;
      out_active_r       <= 1'b0;
      stable_count_r     <= '0;
      previous_changed_r <= 1'b0;
    end else begin
      buf_state_r <= buf_state_nxt;

      // changed flags collect while a buffer is written
      for (int unsigned b = 0; b < 2; b++) begin
        if (i_alloc && i_alloc_buf == 1'(b)) begin
          changed_r[b] <= 1'b0;
        end else if (i_hd_valid && i_hd_buf == 1'(b) && (|i_hd_changed)) begin
          changed_r[b] <= 1'b1;
        end
      end

      if (sweep_start) begin
        sweep_active_r <= 1'b1;
      end else if (crc_done) begin
        sweep_active_r <= 1'b0;
      end

      if (verdict) begin
        stable_count_r <= stable_count_nxt;
        if (head.h == HALF_W'(1) || !head_even) begin
          previous_changed_r <= head.changed;
        end
        if (verdict_stop != STOP_NONE) begin
          queue_valid_r <= '0;
        end else begin
          queue_r[0]       <= queue_r[1];
          queue_valid_r[0] <= queue_valid_r[1];
          queue_valid_r[1] <= 1'b0;
        end
      end

      if (i_hi_done && !(verdict && verdict_stop != STOP_NONE)) begin
        if (verdict) begin
          // the queue shifts in the same cycle
          if (queue_valid_r[1]) begin
            queue_r[1]       <= hi_entry(i_hi_buf);
            queue_valid_r[1] <= 1'b1;
          end else begin
            queue_r[0]       <= hi_entry(i_hi_buf);
            queue_valid_r[0] <= 1'b1;
          end
        end else if (!queue_valid_r[0]) begin
          queue_r[0]       <= hi_entry(i_hi_buf);
          queue_valid_r[0] <= 1'b1;
        end else begin
          queue_r[1]       <= hi_entry(i_hi_buf);
          queue_valid_r[1] <= 1'b1;
        end
      end

      if (i_out_start) begin
        out_active_r <= 1'b1;
      end else if (out_last_taken) begin
        out_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweep_start) begin
      sweep_buf_r <= head.buffer;
    end
    if (i_out_start) begin
      out_buf_r <= i_out_buf;
    end
  end

  function automatic pending_t hi_entry(input logic buffer);
    pending_t entry;
    entry.buffer = buffer;
    entry.h = i_hi_h;
    entry.changed    = changed_r[buffer] || (i_hd_valid && i_hd_buf == buffer && (|i_hd_changed))
                    || (i_hi_h == HALF_W'(1));
    entry.k = i_k;
    entry.f = i_f;
    entry.crc_len = i_crc_len;
    entry.crc_poly = i_crc_poly;
    entry.crc_stop = i_crc_stop;
    entry.sign_count = i_sign_count;
    entry.iter_limit = i_iter_limit;
    return entry;
  endfunction

  // ---------------------------------------------------------------
  // OUTPUTS
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      o_buf_free[b] = buf_state_r[b] == BUF_FREE;
    end
  end

  assign o_verdict_valid = verdict;
  assign o_verdict_h     = head.h;
  assign o_verdict_buf   = head.buffer;
  assign o_verdict_stop  = verdict_stop;
  assign o_verdict_crc   = verdict_crc;
  assign o_out_done      = out_last_taken;

  // ASSERTIONS
`ifndef SYNTHESIS
  // only the half-iteration that owns a buffer writes it
  a_write_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_hd_valid || buf_state_r[i_hd_buf] == BUF_WRITE);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_alloc || buf_state_r[i_alloc_buf] == BUF_FREE);

  a_done_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_hi_done || buf_state_r[i_hi_buf] == BUF_WRITE);

  a_abort_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_abort_done || buf_state_r[i_abort_buf] == BUF_WRITE);

  a_abort_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_abort_done && i_hd_valid && i_hd_buf == i_abort_buf));

  a_out_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_out_start || (buf_state_r[i_out_buf] == BUF_OUTPUT && !out_active_r && !out_busy));

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_hi_done || !queue_valid_r[1] || verdict);

  // first cycle after a reset
  logic in_reset_r;

  always_ff @(posedge i_clk) begin
    in_reset_r <= !i_rst_n;
  end

  a_free_after_reset :
  assert property (@(posedge i_clk) i_rst_n && in_reset_r |->
      buf_state_r == {BUF_FREE, BUF_FREE} && queue_valid_r == '0 && !sweep_active_r &&
      !out_active_r);

  // releases by the owner
  a_verdict_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !verdict || (buf_state_r[head.buffer] == BUF_SWEEP &&
      (head.crc_len == '0 || (sweep_active_r && sweep_buf_r == head.buffer))));

  a_drop_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(verdict && verdict_stop != STOP_NONE && queue_valid_r[1]) ||
      buf_state_r[queue_r[1].buffer] == BUF_SWEEP);

  a_out_done_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !out_last_taken || (out_active_r && buf_state_r[out_buf_r] == BUF_OUTPUT));

  // A buffer is in its sweep state exactly while a queue entry names it, and the queue holds
  // each buffer once
  logic [1:0] queued;

  for (genvar b = 0; b < 2; b++) begin : g_queued
    assign queued[b] = (queue_valid_r[0] && queue_r[0].buffer == 1'(b)) ||
        (queue_valid_r[1] && queue_r[1].buffer == 1'(b));

    a_sweep_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (buf_state_r[b] == BUF_SWEEP) == queued[b]);
  end

  a_queue_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_valid_r[1] |-> queue_valid_r[0] && queue_r[0].buffer != queue_r[1].buffer);

  // the readers read their own buffers, and only while their sweep or read-out is active
  a_sweep_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_active_r |-> queue_valid_r[0] && queue_r[0].buffer == sweep_buf_r);

  a_out_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_active_r |-> buf_state_r[out_buf_r] == BUF_OUTPUT);

  a_sweep_reader_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_busy |-> sweep_active_r);

  a_out_reader_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_busy || o_out_valid |-> out_active_r);

  a_readers_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(sweep_active_r && out_active_r) || (sweep_buf_r != out_buf_r));

  a_verdict_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(verdict && queue_valid_r[1]) || (queue_r[1].h == head.h + 1'b1));

  // A sweep lasts far less than a half-iteration, so the sign rule is always known in time
  a_sign_due_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_hi_done && !i_hi_h[0] && i_sign_count != '0) || due_known);

  logic due_pending_r;
  logic [HALF_W-1:0] due_h_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_pending_r <= 1'b0;
    end else if (i_hi_done && o_sign_due) begin
      due_pending_r <= 1'b1;
      due_h_r <= i_hi_h;
    end else if (verdict && verdict_stop != STOP_NONE) begin
      due_pending_r <= 1'b0;
    end
  end

  a_sign_due_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(verdict && due_pending_r && head.h == due_h_r) || verdict_stop != STOP_NONE);

  // SWEEP QUEUE COVER POINTS
  c_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queue_valid_r == 2'b11);

  c_queue_full_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      verdict && verdict_stop != STOP_NONE && queue_valid_r[1]);

  c_queue_full_shift :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      verdict && verdict_stop == STOP_NONE && queue_valid_r[1]);
`endif

endmodule
