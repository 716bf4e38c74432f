// One write stream of the DMA: command split, strobes, beat buffer, responses and drain.
module stn_dma_wr_stream
  import stn_pkg::*;
  import stn_dma_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // CLIENT COMMAND
    input  logic                   i_cmd_valid,
    output logic                   o_cmd_ready,
    input  logic [ AXI_ADDR_W-1:0] i_cmd_addr,
    input  logic [DMA_BYTES_W-1:0] i_cmd_bytes,

    // CLIENT DATA
    input  logic                  i_valid,
    output logic                  o_ready,
    input  logic [AXI_DATA_W-1:0] i_data,
    output logic                  o_done,
    output logic                  o_err,
    input  logic                  i_abort,

    // BURST REQUEST
    output logic                   o_req_valid,
    output logic [WORD_ADDR_W-1:0] o_req_addr,
    output logic [    BURST_W-1:0] o_req_beats,
    input  logic                   i_req_grant,

    // WRITE BEATS TOWARD THE W CHANNEL
    output logic                  o_beat_valid,
    output logic [AXI_DATA_W-1:0] o_beat_data,
    output logic [AXI_STRB_W-1:0] o_beat_strb,
    input  logic                  i_beat_pop,
    input  logic                  i_burst_sent,

    // WRITE RESPONSES OF THIS STREAM
    input logic i_resp_valid,
    input logic i_resp_err
);

  localparam int unsigned COUNT_W = $clog2(BUFFER_BEATS + 1);
  localparam int unsigned RESPONSES_W = $clog2(WR_RESPONSES_MAX + 1);
  localparam int unsigned QUEUED_W = $clog2(W_ORDER_DEPTH + 1);
  localparam int unsigned ENTRY_W = AXI_DATA_W + AXI_STRB_W;

  // COMMAND QUEUE
  // Slot 0 holds the oldest command. The youngest command held takes the client's beats and
  // issues the bursts while open_r is set.
  logic [CMD_SLOTS_W-1:0] held_r;
  logic [CMD_SLOTS_W-1:0] held_nxt;
  logic open_r;
  logic open_nxt;
  logic [CMD_SLOTS-1:0][QUEUED_W-1:0] unsent_r;  // bursts waiting for the W channel
  logic [CMD_SLOTS-1:0][QUEUED_W-1:0] unsent_nxt;
  logic [CMD_SLOTS-1:0][RESPONSES_W-1:0] unanswered_r;  // bursts waiting for B
  logic [CMD_SLOTS-1:0][RESPONSES_W-1:0] unanswered_nxt;
  logic [CMD_SLOTS-1:0] stop_r;  // ended by an error response or an abort
  logic [CMD_SLOTS-1:0] stop_nxt;
  logic [CMD_SLOTS-1:0] err_r;
  logic [CMD_SLOTS-1:0] err_nxt;

  // OPEN COMMAND
  logic [WORD_ADDR_W-1:0] word_addr_r;  // next burst
  logic [WORD_ADDR_W-1:0] word_addr_nxt;
  logic [CMD_BEATS_W-1:0] issue_left_r;  // beats not yet claimed by a burst
  logic [CMD_BEATS_W-1:0] issue_left_nxt;
  logic [CMD_BEATS_W-1:0] accept_left_r;  // beats the client still owes
  logic [CMD_BEATS_W-1:0] accept_left_nxt;
  logic first_r;  // next client beat is the first of the command
  logic first_nxt;
  logic [AXI_STRB_W-1:0] strb_first_r;
  logic [AXI_STRB_W-1:0] strb_first_nxt;
  logic [AXI_STRB_W-1:0] strb_last_r;
  logic [AXI_STRB_W-1:0] strb_last_nxt;
  logic [COUNT_W-1:0] unclaimed_r;  // buffered beats not yet in a burst
  logic [COUNT_W-1:0] unclaimed_nxt;

  // STREAM
  logic [QUEUED_W-1:0] queued_r;  // bursts waiting for the W channel
  logic [QUEUED_W-1:0] queued_nxt;
  logic [RESPONSES_W-1:0] responses_r;  // bursts waiting for B
  logic [RESPONSES_W-1:0] responses_nxt;
  logic done_r;
  logic done_nxt;
  logic done_err_r;
  logic done_err_nxt;

  logic cmd_accept;
  logic [CMD_BEATS_W-1:0] cmd_beats;
  logic [CMD_INDEX_W-1:0] open_slot;
  logic [CMD_INDEX_W-1:0] sent_slot;
  logic [CMD_INDEX_W-1:0] answer_slot;
  logic [CMD_SLOTS_W-1:0] kept;
  logic open_stopped;
  logic head_open;
  logic client_beat;
  logic beat_push;
  logic [AXI_STRB_W-1:0] push_strb;
  logic [WORD_OFFSET_W-1:0] cmd_end_lane;
  logic [AXI_STRB_W-1:0] cmd_strb_first;
  logic [AXI_STRB_W-1:0] cmd_strb_last;
  logic buffer_push_ready;
  logic buffer_pop_valid;
  logic buffer_pop;
  logic buffer_flush;
  logic [ENTRY_W-1:0] buffer_pop_data;
  logic [COUNT_W-1:0] buffer_count;

  // CLIENT SIDE
  // A further command is taken once the one held has claimed all its beats
  assign o_cmd_ready = i_rst_n && ((held_r == '0) || ((held_r == CMD_SLOTS_W'(1)) && !open_r));
  assign cmd_accept = i_cmd_valid && o_cmd_ready;
  assign cmd_beats = command_beats(i_cmd_addr[WORD_OFFSET_W-1:0], i_cmd_bytes);

  assign open_slot = CMD_INDEX_W'(held_r == CMD_SLOTS_W'(2));
  assign open_stopped = open_r && stop_r[open_slot];
  assign head_open = open_r && (held_r == CMD_SLOTS_W'(1));

  // After an error or abort, the rest of the open command's data is taken and dropped
  always_comb begin
    o_ready = 1'b0;
    if (i_rst_n && open_r && (accept_left_r != '0)) begin
      if (!open_stopped) begin
        o_ready = buffer_push_ready;
      end else begin
        o_ready = 1'b1;
      end
    end
  end

  assign client_beat = i_valid && o_ready;
  assign beat_push = client_beat && !open_stopped;
  assign o_done = done_r;
  assign o_err = done_r && done_err_r;

  // STROBES
  assign cmd_end_lane = i_cmd_addr[WORD_OFFSET_W-1:0] + i_cmd_bytes[WORD_OFFSET_W-1:0] - 1'b1;
  assign cmd_strb_first = AXI_STRB_W'({AXI_STRB_W{1'b1}} << i_cmd_addr[WORD_OFFSET_W-1:0]);
  // The inverted lane counts the lanes above the last byte
  assign cmd_strb_last = AXI_STRB_W'({AXI_STRB_W{1'b1}} >> (~cmd_end_lane));

  always_comb begin
    push_strb = '1;
    if (first_r) begin
      push_strb = push_strb & strb_first_r;
    end
    if (accept_left_r == CMD_BEATS_W'(1)) begin
      push_strb = push_strb & strb_last_r;
    end
  end

  // BURST REQUEST
  // A burst is offered only when all its beats sit in the buffer
  assign o_req_addr = word_addr_r;
  assign o_req_beats = burst_beats(word_addr_r[PAGE_W-1:0], issue_left_r);
  assign o_req_valid = open_r && !stop_r[open_slot] && (issue_left_r != '0) &&
      (unclaimed_r >= COUNT_W'(o_req_beats)) && (responses_r != RESPONSES_W'(WR_RESPONSES_MAX));

  // BEATS TOWARD THE W CHANNEL
  assign o_beat_valid = buffer_pop_valid;
  assign o_beat_data = buffer_pop_data[AXI_DATA_W-1:0];
  assign o_beat_strb = buffer_pop_data[AXI_DATA_W+:AXI_STRB_W];

  // Beats not claimed by an issued burst are thrown away once the claimed ones have gone
  assign buffer_flush = open_stopped && (queued_r == '0) && buffer_pop_valid;
  assign buffer_pop = i_beat_pop || buffer_flush;

  // W beats and responses of one stream come in burst order, and so in command order
  assign sent_slot = CMD_INDEX_W'(unsent_r[0] == '0);
  assign answer_slot = CMD_INDEX_W'(unanswered_r[0] == '0);

  // COMMAND STATE
  always_comb begin
    held_nxt        = held_r;
    open_nxt        = open_r;
    unsent_nxt      = unsent_r;
    unanswered_nxt  = unanswered_r;
    stop_nxt        = stop_r;
    err_nxt         = err_r;
    word_addr_nxt   = word_addr_r;
    issue_left_nxt  = issue_left_r;
    accept_left_nxt = accept_left_r;
    first_nxt       = first_r;
    strb_first_nxt  = strb_first_r;
    strb_last_nxt   = strb_last_r;
    unclaimed_nxt   = unclaimed_r;
    queued_nxt      = queued_r;
    responses_nxt   = responses_r;
    done_nxt        = 1'b0;
    done_err_nxt    = done_err_r;
    kept            = held_r;

    if (client_beat) begin
      accept_left_nxt = accept_left_r - 1'b1;
      first_nxt       = 1'b0;
    end

    unclaimed_nxt = unclaimed_r + COUNT_W'(beat_push) - (i_req_grant ? COUNT_W'(o_req_beats) : '0);

    if (i_req_grant) begin
      word_addr_nxt = word_addr_r + WORD_ADDR_W'(o_req_beats);
      issue_left_nxt = issue_left_r - CMD_BEATS_W'(o_req_beats);
      unsent_nxt[open_slot] = unsent_r[open_slot] + 1'b1;
      unanswered_nxt[open_slot] = unanswered_r[open_slot] + 1'b1;
      if (issue_left_r == CMD_BEATS_W'(o_req_beats)) begin
        open_nxt = 1'b0;
      end
    end

    queued_nxt = queued_r + QUEUED_W'(i_req_grant) - QUEUED_W'(i_burst_sent);
    responses_nxt = responses_r + RESPONSES_W'(i_req_grant) - RESPONSES_W'(i_resp_valid);

    if (i_burst_sent) begin
      unsent_nxt[sent_slot] = unsent_nxt[sent_slot] - 1'b1;
    end

    if (i_resp_valid) begin
      unanswered_nxt[answer_slot] = unanswered_nxt[answer_slot] - 1'b1;
      if (i_resp_err) begin
        err_nxt[answer_slot]  = 1'b1;
        stop_nxt[answer_slot] = 1'b1;
      end
    end

    // An abort ends every command held before this cycle
    if (i_abort) begin
      for (int unsigned s = 0; s < CMD_SLOTS; s++) begin
        if (CMD_SLOTS_W'(s) < held_r) begin
          stop_nxt[s] = 1'b1;
        end
      end
    end

    // Slot 0 ends when its bursts are sent and answered. If it is still open it was stopped,
    // and its buffered beats must be gone as well.
    if ((held_r != '0) && (unsent_r[0] == '0) && (unanswered_r[0] == '0) &&
        (!head_open || (stop_r[0] && (buffer_count == '0)))) begin
      done_nxt          = 1'b1;
      done_err_nxt      = err_nxt[0];
      kept              = held_r - 1'b1;
      unsent_nxt[0]     = unsent_nxt[1];
      unanswered_nxt[0] = unanswered_nxt[1];
      stop_nxt[0]       = stop_nxt[1];
      err_nxt[0]        = err_nxt[1];
      unsent_nxt[1]     = '0;
      unanswered_nxt[1] = '0;
      stop_nxt[1]       = 1'b0;
      err_nxt[1]        = 1'b0;
      if (head_open) begin
        open_nxt = 1'b0;
      end
    end

    // New command behind the ones kept
    held_nxt = kept;
    if (cmd_accept) begin
      held_nxt                           = kept + 1'b1;
      open_nxt                           = 1'b1;
      word_addr_nxt                      = i_cmd_addr[AXI_ADDR_W-1:WORD_OFFSET_W];
      issue_left_nxt                     = cmd_beats;
      accept_left_nxt                    = cmd_beats;
      first_nxt                          = 1'b1;
      unclaimed_nxt                      = '0;
      strb_first_nxt                     = cmd_strb_first;
      strb_last_nxt                      = cmd_strb_last;
      unsent_nxt[CMD_INDEX_W'(kept)]     = '0;
      unanswered_nxt[CMD_INDEX_W'(kept)] = '0;
      stop_nxt[CMD_INDEX_W'(kept)]       = 1'b0;
      err_nxt[CMD_INDEX_W'(kept)]        = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r        <= '0;
      open_r        <= 1'b0;
      unsent_r      <= '0;
      unanswered_r  <= '0;
      stop_r        <= '0;
      err_r         <= '0;
      word_addr_r   <= '0;
      issue_left_r  <= '0;
      accept_left_r <= '0;
      first_r       <= 1'b0;
      strb_first_r  <= '0;
      strb_last_r   <= '0;
      unclaimed_r   <= '0;
      queued_r      <= '0;
      responses_r   <= '0;
      done_r        <= 1'b0;
      done_err_r    <= 1'b0;
    end else begin
      held_r        <= held_nxt;
      open_r        <= open_nxt;
      unsent_r      <= unsent_nxt;
      unanswered_r  <= unanswered_nxt;
      stop_r        <= stop_nxt;
      err_r         <= err_nxt;
      word_addr_r   <= word_addr_nxt;
      issue_left_r  <= issue_left_nxt;
      accept_left_r <= accept_left_nxt;
      first_r       <= first_nxt;
      strb_first_r  <= strb_first_nxt;
      strb_last_r   <= strb_last_nxt;
      unclaimed_r   <= unclaimed_nxt;
      queued_r      <= queued_nxt;
      responses_r   <= responses_nxt;
      done_r        <= done_nxt;
      done_err_r    <= done_err_nxt;
    end
  end

  // BEAT BUFFER
  stn_dma_buffer #(
      .WIDTH(ENTRY_W),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(beat_push),
      .o_push_ready(buffer_push_ready),
      .i_push_data ({push_strb, i_data}),
      .o_pop_valid (buffer_pop_valid),
      .i_pop_ready (buffer_pop),
      .o_pop_data  (buffer_pop_data),
      .o_count     (buffer_count)
  );

  // ASSERTIONS
  // The request compares the burst length in the buffer's count width
  if (BUFFER_BEATS < BURST_BEATS_MAX) begin : g_buffer_holds_burst
    $error("BUFFER_BEATS must hold a whole burst");
  end

`ifndef SYNTHESIS
  logic [COUNT_W-1:0] claimed_r;  // buffered beats of issued bursts not yet sent

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claimed_r <= '0;
    end else begin
      claimed_r <= claimed_r + (i_req_grant ? COUNT_W'(o_req_beats) : '0) - COUNT_W'(i_beat_pop);
    end
  end

  a_command_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cmd_accept || (i_cmd_bytes != '0));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_req_grant || o_req_valid);

  a_pop_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_beat_pop || (buffer_pop_valid && (claimed_r != '0) && !buffer_flush));

  a_beats_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (open_r && !open_stopped) ? (32'(unclaimed_r) + 32'(claimed_r) == 32'(buffer_count)) :
      (open_r || (32'(claimed_r) == 32'(buffer_count))));

  a_claims_match_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(open_r && !open_stopped) || (issue_left_r >= accept_left_r));

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_resp_valid || (responses_r != '0) && (unanswered_r[answer_slot] != '0));

  a_burst_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_burst_sent || (queued_r != '0) && (unsent_r[sent_slot] != '0));

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queued_r) <= W_ORDER_DEPTH);

  // Queue bookkeeping: every burst waiting for W or B has its command
  a_queue_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(unsent_r[0]) + 32'(unsent_r[1]) == 32'(queued_r)) &&
      (32'(unanswered_r[0]) + 32'(unanswered_r[1]) == 32'(responses_r)));

  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(held_r) <= CMD_SLOTS);

  a_free_slots_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((held_r != '0) || ((unanswered_r[0] == '0) && (unsent_r[0] == '0) && !stop_r[0])) &&
      ((held_r == CMD_SLOTS_W'(2)) || ((unanswered_r[1] == '0) && (unsent_r[1] == '0) &&
      !stop_r[1])));

  a_open_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !open_r || (held_r != '0));

  // Without an open command every buffered beat is claimed by a burst
  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (held_r != '0) || ((buffer_count == '0) && (responses_r == '0) && (queued_r == '0)));

  // Every done pulse ends a command that the stream held, so two in a row need two commands
  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_nxt |-> (held_r != '0) && (held_nxt == held_r - 1'b1 + CMD_SLOTS_W'(cmd_accept)));
`endif

endmodule
