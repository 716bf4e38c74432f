// One read stream of the DMA: command queue, burst split, buffer reservation, delivery and drain.
module stn_dma_rd_stream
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
    output logic                  o_valid,
    input  logic                  i_ready,
    output logic [AXI_DATA_W-1:0] o_data,
    output logic                  o_last,
    output logic                  o_done,
    output logic                  o_err,
    input  logic                  i_abort,

    // BURST REQUEST
    output logic                   o_req_valid,
    output logic [WORD_ADDR_W-1:0] o_req_addr,
    output logic [    BURST_W-1:0] o_req_beats,
    input  logic                   i_req_grant,

    // READ BEATS OF THIS STREAM
    input logic                  i_beat_valid,
    input logic [AXI_DATA_W-1:0] i_beat_data,
    input logic                  i_beat_err
);

  localparam int unsigned CREDIT_W = $clog2(BUFFER_BEATS + 1);
  localparam logic [CREDIT_W-1:0] ALL_CREDITS = CREDIT_W'(BUFFER_BEATS);

  // COMMAND QUEUE
  // Slot 0 holds the oldest command, whose beats are handed over. The youngest command held
  // issues the bursts while issuing_r is set.
  logic [CMD_SLOTS_W-1:0] held_r;
  logic [CMD_SLOTS_W-1:0] held_nxt;
  logic issuing_r;
  logic issuing_nxt;
  logic [CMD_SLOTS-1:0][CREDIT_W-1:0] due_r;  // beats requested and not yet popped
  logic [CMD_SLOTS-1:0][CREDIT_W-1:0] due_nxt;
  logic [CMD_SLOTS-1:0][CREDIT_W-1:0] owed_r;  // beats requested and not yet received
  logic [CMD_SLOTS-1:0][CREDIT_W-1:0] owed_nxt;
  logic [CMD_SLOTS-1:0] stop_r;  // ended by an error response or an abort
  logic [CMD_SLOTS-1:0] stop_nxt;
  logic [CMD_SLOTS-1:0] err_r;
  logic [CMD_SLOTS-1:0] err_nxt;
  logic [CMD_BEATS_W-1:0] next_beats_r;  // beats of the command in slot 1
  logic [CMD_BEATS_W-1:0] next_beats_nxt;

  // ISSUE AND DELIVERY
  logic [WORD_ADDR_W-1:0] word_addr_r;  // next burst
  logic [WORD_ADDR_W-1:0] word_addr_nxt;
  logic [CMD_BEATS_W-1:0] issue_left_r;  // beats not yet requested
  logic [CMD_BEATS_W-1:0] issue_left_nxt;
  logic [CMD_BEATS_W-1:0] deliver_left_r;  // beats of slot 0 not yet handed to the client
  logic [CMD_BEATS_W-1:0] deliver_left_nxt;
  logic [CREDIT_W-1:0] credit_r;  // buffer entries not reserved by a burst
  logic [CREDIT_W-1:0] credit_nxt;
  logic done_r;
  logic done_nxt;
  logic done_err_r;
  logic done_err_nxt;

  logic cmd_accept;
  logic [CMD_BEATS_W-1:0] cmd_beats;
  logic [CMD_INDEX_W-1:0] issue_slot;
  logic [CMD_INDEX_W-1:0] receive_slot;
  logic [CMD_SLOTS_W-1:0] kept;
  logic head_stopped;
  logic head_discard;
  logic buffer_push_ready;
  logic buffer_pop_valid;
  logic buffer_pop;
  logic [AXI_DATA_W-1:0] buffer_pop_data;
  logic [CREDIT_W-1:0] buffer_count;
  logic deliver;

  // CLIENT SIDE
  // A further command is taken once the one held has issued its last burst
  assign o_cmd_ready = i_rst_n && ((held_r == '0) || ((held_r == CMD_SLOTS_W'(1)) && !issuing_r));
  assign cmd_accept = i_cmd_valid && o_cmd_ready;
  assign cmd_beats = command_beats(i_cmd_addr[WORD_OFFSET_W-1:0], i_cmd_bytes);

  // Beats of slot 0 come first in the buffer, so the head beat is its own while it has some due
  assign head_stopped = stop_r[0];
  assign o_valid = buffer_pop_valid && (held_r != '0) && !head_stopped && (due_r[0] != '0);
  assign o_data = buffer_pop_data;
  assign o_last = deliver_left_r == CMD_BEATS_W'(1);
  assign o_done = done_r;
  assign o_err = done_r && done_err_r;

  assign deliver = o_valid && i_ready;
  assign head_discard = buffer_pop_valid && (held_r != '0) && head_stopped && (due_r[0] != '0);
  assign buffer_pop = deliver || head_discard;

  // BURST REQUEST
  assign issue_slot = CMD_INDEX_W'(held_r == CMD_SLOTS_W'(2));
  assign o_req_addr = word_addr_r;
  assign o_req_beats = burst_beats(word_addr_r[PAGE_W-1:0], issue_left_r);
  assign o_req_valid = issuing_r && !stop_r[issue_slot] && (issue_left_r != '0) &&
      (credit_r >= CREDIT_W'(o_req_beats));

  // READ BEATS
  // Beats of one ID arrive in burst order, so a beat belongs to slot 0 while it still owes any
  assign receive_slot = CMD_INDEX_W'(owed_r[0] == '0);

  // COMMAND STATE
  always_comb begin
    held_nxt = held_r;
    issuing_nxt = issuing_r;
    due_nxt = due_r;
    owed_nxt = owed_r;
    stop_nxt = stop_r;
    err_nxt = err_r;
    next_beats_nxt = next_beats_r;
    word_addr_nxt = word_addr_r;
    issue_left_nxt = issue_left_r;
    deliver_left_nxt = deliver_left_r;
    done_nxt = 1'b0;
    done_err_nxt = done_err_r;
    kept = held_r;

    credit_nxt = credit_r + CREDIT_W'(buffer_pop) - (i_req_grant ? CREDIT_W'(o_req_beats) : '0);

    // Burst granted
    if (i_req_grant) begin
      word_addr_nxt = word_addr_r + WORD_ADDR_W'(o_req_beats);
      issue_left_nxt = issue_left_r - CMD_BEATS_W'(o_req_beats);
      due_nxt[issue_slot] = due_r[issue_slot] + CREDIT_W'(o_req_beats);
      owed_nxt[issue_slot] = owed_r[issue_slot] + CREDIT_W'(o_req_beats);
      if (issue_left_r == CMD_BEATS_W'(o_req_beats)) begin
        issuing_nxt = 1'b0;
      end
    end

    // Beat received
    if (i_beat_valid) begin
      owed_nxt[receive_slot] = owed_nxt[receive_slot] - 1'b1;
      if (i_beat_err) begin
        err_nxt[receive_slot]  = 1'b1;
        stop_nxt[receive_slot] = 1'b1;
      end
    end

    // Beat handed over or thrown away
    if (buffer_pop) begin
      due_nxt[0] = due_nxt[0] - 1'b1;
    end
    if (deliver) begin
      deliver_left_nxt = deliver_left_r - 1'b1;
    end

    // An abort ends every command held before this cycle
    if (i_abort) begin
      for (int unsigned s = 0; s < CMD_SLOTS; s++) begin
        if (CMD_SLOTS_W'(s) < held_r) begin
          stop_nxt[s] = 1'b1;
        end
      end
    end
    if (stop_nxt[issue_slot]) begin
      issuing_nxt = 1'b0;
    end

    // Slot 0 ends once it issues nothing more and every beat it asked for is popped
    if ((held_r != '0) && !(issuing_r && (held_r == CMD_SLOTS_W'(1))) && (due_nxt[0] == '0)) begin
      done_nxt         = 1'b1;
      done_err_nxt     = err_nxt[0];
      kept             = held_r - 1'b1;
      due_nxt[0]       = due_nxt[1];
      owed_nxt[0]      = owed_nxt[1];
      stop_nxt[0]      = stop_nxt[1];
      err_nxt[0]       = err_nxt[1];
      due_nxt[1]       = '0;
      owed_nxt[1]      = '0;
      stop_nxt[1]      = 1'b0;
      err_nxt[1]       = 1'b0;
      deliver_left_nxt = next_beats_r;
    end

    // New command behind the ones kept
    held_nxt = kept;
    if (cmd_accept) begin
      held_nxt       = kept + 1'b1;
      issuing_nxt    = 1'b1;
      word_addr_nxt  = i_cmd_addr[AXI_ADDR_W-1:WORD_OFFSET_W];
      issue_left_nxt = cmd_beats;
      if (kept == '0) begin
        deliver_left_nxt = cmd_beats;
      end else begin
        next_beats_nxt = cmd_beats;
      end
      due_nxt[CMD_INDEX_W'(kept)]  = '0;
      owed_nxt[CMD_INDEX_W'(kept)] = '0;
      stop_nxt[CMD_INDEX_W'(kept)] = 1'b0;
      err_nxt[CMD_INDEX_W'(kept)]  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r         <= '0;
      issuing_r      <= 1'b0;
      due_r          <= '0;
      owed_r         <= '0;
      stop_r         <= '0;
      err_r          <= '0;
      next_beats_r   <= '0;
      word_addr_r    <= '0;
      issue_left_r   <= '0;
      deliver_left_r <= '0;
      credit_r       <= ALL_CREDITS;
      done_r         <= 1'b0;
      done_err_r     <= 1'b0;
    end else begin
      held_r         <= held_nxt;
      issuing_r      <= issuing_nxt;
      due_r          <= due_nxt;
      owed_r         <= owed_nxt;
      stop_r         <= stop_nxt;
      err_r          <= err_nxt;
      next_beats_r   <= next_beats_nxt;
      word_addr_r    <= word_addr_nxt;
      issue_left_r   <= issue_left_nxt;
      deliver_left_r <= deliver_left_nxt;
      credit_r       <= credit_nxt;
      done_r         <= done_nxt;
      done_err_r     <= done_err_nxt;
    end
  end

  // BEAT BUFFER
  // Every beat was reserved at its grant, so beats of an ended command are buffered and popped
  stn_dma_buffer #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_beat_valid),
      .o_push_ready(buffer_push_ready),
      .i_push_data (i_beat_data),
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
  logic [CREDIT_W-1:0] in_flight_r;  // beats requested and not yet received
  logic [31:0] due_sum;
  logic [31:0] owed_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + (i_req_grant ? CREDIT_W'(o_req_beats) : '0) -
          CREDIT_W'(i_beat_valid);
    end
  end

  always_comb begin
    due_sum  = '0;
    owed_sum = '0;
    for (int unsigned s = 0; s < CMD_SLOTS; s++) begin
      due_sum  = due_sum + 32'(due_r[s]);
      owed_sum = owed_sum + 32'(owed_r[s]);
    end
  end

  a_command_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cmd_accept || (i_cmd_bytes != '0));

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_beat_valid || buffer_push_ready);

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_beat_valid || (in_flight_r != '0) && (owed_r[receive_slot] != '0));

  a_beats_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(credit_r) + 32'(in_flight_r) + 32'(buffer_count) == BUFFER_BEATS);

  // Queue bookkeeping: every reserved entry and every beat on its way has its command
  a_queue_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(credit_r) + due_sum == BUFFER_BEATS) && (owed_sum == 32'(in_flight_r)));

  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(held_r) <= CMD_SLOTS);

  a_free_slots_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((held_r != '0) || ((due_r[0] == '0) && !stop_r[0] && !err_r[0])) &&
      ((held_r == CMD_SLOTS_W'(2)) || ((due_r[1] == '0) && !stop_r[1] && !err_r[1])));

  a_issuing_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !issuing_r || (held_r != '0));

  a_owed_within_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (owed_r[0] <= due_r[0]) && (owed_r[1] <= due_r[1]));

  // Slot 1 asks for beats only once slot 0 has asked for all of its own
  a_order_of_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_req_grant && (issue_slot == CMD_INDEX_W'(1))) || (held_r == CMD_SLOTS_W'(2)));

  a_no_excess_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(issuing_r && (held_r == CMD_SLOTS_W'(1)) && !stop_r[0]) ||
      (issue_left_r <= deliver_left_r));

  a_deliver_in_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !deliver || (deliver_left_r != '0));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_req_grant || o_req_valid);

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (held_r != '0) || (credit_r == ALL_CREDITS));

  a_client_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready && !i_abort && !(i_beat_valid && i_beat_err && (receive_slot == '0))
      |=> o_valid && $stable(
      o_data
  ) && $stable(
      o_last
  ));

  // Every done pulse ends a command that the stream held, so two in a row need two commands
  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_nxt |-> (held_r != '0) && (held_nxt == held_r - 1'b1 + CMD_SLOTS_W'(cmd_accept)));
`endif

endmodule
