// Stream ownership, command and beat order, outstanding reads and error isolation of stn_dma.
module stn_dma_props
  import stn_pkg::*;
  import stn_dma_pkg::*;
#(
    parameter bit [RD_STREAMS-1:0] CHECK_READS = '1,  // read streams whose properties are on
    parameter bit [WR_STREAMS-1:0] CHECK_WRITES = '1,  // write streams whose properties are on
    parameter bit CHECK_DATA = 1'b1,  // compare the data of the watched read beat
    parameter int unsigned DATA_BITS = AXI_DATA_W  // lanes compared
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    // Read streams
    input logic [RD_STREAMS-1:0]                  i_rd_cmd_valid,
    input logic [RD_STREAMS-1:0]                  o_rd_cmd_ready,
    input logic [RD_STREAMS-1:0][ AXI_ADDR_W-1:0] i_rd_cmd_addr,
    input logic [RD_STREAMS-1:0][DMA_BYTES_W-1:0] i_rd_cmd_bytes,
    input logic [RD_STREAMS-1:0]                  o_rd_valid,
    input logic [RD_STREAMS-1:0]                  i_rd_ready,
    input logic [RD_STREAMS-1:0][ AXI_DATA_W-1:0] o_rd_data,
    input logic [RD_STREAMS-1:0]                  o_rd_last,
    input logic [RD_STREAMS-1:0]                  o_rd_done,
    input logic [RD_STREAMS-1:0]                  o_rd_err,
    input logic [RD_STREAMS-1:0]                  i_rd_abort,
    input logic [RD_STREAMS-1:0]                  rd_grant,
    // Write streams
    input logic [WR_STREAMS-1:0]                  i_wr_cmd_valid,
    input logic [WR_STREAMS-1:0]                  o_wr_cmd_ready,
    input logic [WR_STREAMS-1:0][ AXI_ADDR_W-1:0] i_wr_cmd_addr,
    input logic [WR_STREAMS-1:0][DMA_BYTES_W-1:0] i_wr_cmd_bytes,
    input logic [WR_STREAMS-1:0]                  i_wr_valid,
    input logic [WR_STREAMS-1:0]                  o_wr_ready,
    input logic [WR_STREAMS-1:0]                  o_wr_done,
    input logic [WR_STREAMS-1:0]                  o_wr_err,
    input logic [WR_STREAMS-1:0]                  i_wr_abort,
    input logic [WR_STREAMS-1:0]                  wr_grant,
    // AXI4 manager
    input logic                                   o_axi_awvalid,
    input logic                                   i_axi_awready,
    input logic [  AXI_ID_W-1:0]                  o_axi_awid,
    input logic [ AXI_LEN_W-1:0]                  o_axi_awlen,
    input logic                                   i_axi_bvalid,
    input logic                                   o_axi_bready,
    input logic [  AXI_ID_W-1:0]                  i_axi_bid,
    input logic [           1:0]                  i_axi_bresp,
    input logic                                   o_axi_arvalid,
    input logic                                   i_axi_arready,
    input logic [  AXI_ID_W-1:0]                  o_axi_arid,
    input logic [ AXI_LEN_W-1:0]                  o_axi_arlen,
    input logic                                   i_axi_rvalid,
    input logic                                   o_axi_rready,
    input logic [  AXI_ID_W-1:0]                  i_axi_rid,
    input logic [AXI_DATA_W-1:0]                  i_axi_rdata,
    input logic [           1:0]                  i_axi_rresp,
    input logic                                   i_axi_rlast
);

  localparam int unsigned READS_W = READS_OUTSTANDING_W + 1;
  localparam int unsigned OWED_W = 6;

  logic ar_handshake;
  logic aw_handshake;
  logic r_handshake;
  logic b_handshake;
  logic [CMD_BEATS_W-1:0] ar_beats;
  logic [CMD_BEATS_W-1:0] aw_beats;
  logic [READS_W-1:0] reads_r;  // AR accepted, RLAST not yet seen

  assign ar_handshake = o_axi_arvalid && i_axi_arready;
  assign aw_handshake = o_axi_awvalid && i_axi_awready;
  assign r_handshake = i_axi_rvalid && o_axi_rready;
  assign b_handshake = i_axi_bvalid && o_axi_bready;
  assign ar_beats = CMD_BEATS_W'(o_axi_arlen) + 1'b1;
  assign aw_beats = CMD_BEATS_W'(o_axi_awlen) + 1'b1;

  // WATCH PICK
  logic [15:0] pick_r;  // LFSR for the watched beats of simulation

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r <= 16'hACE1;
    end else begin
      pick_r <= {pick_r[14:0], pick_r[15] ^ pick_r[13] ^ pick_r[12] ^ pick_r[10]};
    end
  end

  // OUTSTANDING READS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
    end else begin
      reads_r <= reads_r + READS_W'(ar_handshake) - READS_W'(r_handshake && i_axi_rlast);
    end
  end

  // A burst in the AR register counts, because nothing can stop it going out
  p_reads_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(reads_r) + 32'(o_axi_arvalid) <= READS_OUTSTANDING);

  // READ STREAMS
  // Each stream holds up to two commands, slot 0 the oldest. The checker gives every AR burst,
  // R beat and client beat of the stream's ID to a command by the order rules of the contract.
  for (genvar r = 0; r < RD_STREAMS; r++) begin : g_rd
    logic                                    accept;
    logic                                    take;
    logic                                    own_ar;
    logic                                    own_r;
    logic                                    ar_waiting;  // a burst of this ID in the AR register
    logic                                    remaining;  // a command left after this cycle's done
    logic [       CMD_INDEX_W-1:0]           ar_slot;
    logic [       CMD_INDEX_W-1:0]           r_slot;
    logic [       CMD_INDEX_W-1:0]           grant_slot;
    logic [       CMD_INDEX_W-1:0]           take_slot;
    logic [       CMD_SLOTS_W-1:0]           held_r;
    logic                                    old_ar_r;  // the AR register holds a slot 0 burst
    logic [         CMD_SLOTS-1:0][CMD_BEATS_W-1:0] beats_r;  // beats of the command
    logic [         CMD_SLOTS-1:0][CMD_BEATS_W-1:0] requested_r;  // beats asked for on AR
    logic [         CMD_SLOTS-1:0][CMD_BEATS_W-1:0] received_r;  // R beats of this ID
    logic [         CMD_SLOTS-1:0][CMD_BEATS_W-1:0] taken_r;  // beats handed to the client
    logic [         CMD_SLOTS-1:0]                  error_r;
    logic [         CMD_SLOTS-1:0]                  error_late_r;
    logic [         CMD_SLOTS-1:0]                  abort_r;
    logic [         CMD_SLOTS-1:0][CMD_BEATS_W-1:0] watch_r;
    logic [         CMD_SLOTS-1:0]                  watch_seen_r;
    logic [         CMD_SLOTS-1:0][  DATA_BITS-1:0] watch_data_r;
    logic [                   3:0]                  bursts_r;  // bursts of this ID on the bus

    assign accept = i_rd_cmd_valid[r] && o_rd_cmd_ready[r];
    assign take = o_rd_valid[r] && i_rd_ready[r];
    assign own_ar = ar_handshake && (o_axi_arid == RD_STREAM_ID[r]);
    assign own_r = r_handshake && (i_axi_rid == RD_STREAM_ID[r]);
    assign ar_waiting = o_axi_arvalid && (o_axi_arid == RD_STREAM_ID[r]);
    assign remaining = held_r > CMD_SLOTS_W'(o_rd_done[r]);

    // Slot 1 issues once slot 0 has stopped issuing, except for a burst already in the register
    assign ar_slot = CMD_INDEX_W'((held_r == CMD_SLOTS_W'(2)) && !old_ar_r);
    assign grant_slot = CMD_INDEX_W'(held_r == CMD_SLOTS_W'(2));
    assign r_slot = CMD_INDEX_W'(received_r[0] == requested_r[0]);
    // In the cycle of a done pulse the beat handed over is the next command's
    assign take_slot = CMD_INDEX_W'(o_rd_done[r]);

    // Watched beat of each command, any index in a proof and a pseudo-random one in simulation.
    // The simulation pick avoids $urandom so the testbench keeps its random sequence.
`ifdef FORMAL
    logic [CMD_BEATS_W-1:0] watch_pick;  // undriven, so the solver chooses it
`else
    logic [CMD_BEATS_W-1:0] watch_pick;

    assign watch_pick = CMD_BEATS_W'(32'(pick_r) % 32'(command_beats(
        i_rd_cmd_addr[r][WORD_OFFSET_W-1:0], i_rd_cmd_bytes[r]
    )));
`endif

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r       <= '0;
        old_ar_r     <= 1'b0;
        beats_r      <= '0;
        requested_r  <= '0;
        received_r   <= '0;
        taken_r      <= '0;
        error_r      <= '0;
        error_late_r <= '0;
        abort_r      <= '0;
        watch_r      <= '0;
        watch_seen_r <= '0;
        bursts_r     <= '0;
      end else begin
        logic [CMD_SLOTS-1:0][CMD_BEATS_W-1:0] beats;
        logic [CMD_SLOTS-1:0][CMD_BEATS_W-1:0] requested;
        logic [CMD_SLOTS-1:0][CMD_BEATS_W-1:0] received;
        logic [CMD_SLOTS-1:0][CMD_BEATS_W-1:0] taken;
        logic [CMD_SLOTS-1:0] error;
        logic [CMD_SLOTS-1:0] error_late;
        logic [CMD_SLOTS-1:0] abort;
        logic [CMD_SLOTS-1:0][CMD_BEATS_W-1:0] watch;
        logic [CMD_SLOTS-1:0] watch_seen;
        logic [CMD_SLOTS-1:0][DATA_BITS-1:0] watch_data;
        logic [CMD_SLOTS_W-1:0] held;
        logic old_ar;

        beats      = beats_r;
        requested  = requested_r;
        received   = received_r;
        taken      = taken_r;
        error      = error_r;
        error_late = error_r;
        abort      = abort_r;
        watch      = watch_r;
        watch_seen = watch_seen_r;
        watch_data = watch_data_r;
        held       = held_r;
        old_ar     = old_ar_r;

        bursts_r <= bursts_r + 4'(own_ar) - 4'(own_r && i_axi_rlast);

        if (own_ar) begin
          requested[ar_slot] = requested[ar_slot] + ar_beats;
          old_ar = 1'b0;
        end
        if (own_r) begin
          if (received[r_slot] == watch[r_slot]) begin
            watch_seen[r_slot] = 1'b1;
            watch_data[r_slot] = i_axi_rdata[DATA_BITS-1:0];
          end
          received[r_slot] = received[r_slot] + 1'b1;
          if (i_axi_rresp[1]) begin
            error[r_slot] = 1'b1;
          end
        end
        if (take) begin
          taken[take_slot] = taken[take_slot] + 1'b1;
        end
        if (i_rd_abort[r]) begin
          for (int unsigned s = 0; s < CMD_SLOTS; s++) begin
            if (CMD_SLOTS_W'(s) < held_r) begin
              abort[s] = 1'b1;
            end
          end
        end

        if (o_rd_done[r] && (held_r != '0)) begin
          held = held_r - 1'b1;
          beats[0] = beats[1];
          requested[0] = requested[1];
          received[0] = received[1];
          taken[0] = taken[1];
          error[0] = error[1];
          error_late[0] = error_late[1];
          abort[0] = abort[1];
          watch[0] = watch[1];
          watch_seen[0] = watch_seen[1];
          watch_data[0] = watch_data[1];
          requested[1] = '0;
          received[1] = '0;
          taken[1] = '0;
          error[1] = 1'b0;
          error_late[1] = 1'b0;
        end

        if (accept && (held < CMD_SLOTS_W'(CMD_SLOTS))) begin
          beats[CMD_INDEX_W'(held)] = command_beats(i_rd_cmd_addr[r][WORD_OFFSET_W-1:0],
                                                    i_rd_cmd_bytes[r]);
          requested[CMD_INDEX_W'(held)] = '0;
          received[CMD_INDEX_W'(held)] = '0;
          taken[CMD_INDEX_W'(held)] = '0;
          error[CMD_INDEX_W'(held)] = 1'b0;
          error_late[CMD_INDEX_W'(held)] = 1'b0;
          abort[CMD_INDEX_W'(held)] = 1'b0;
          watch[CMD_INDEX_W'(held)] = watch_pick;
          watch_seen[CMD_INDEX_W'(held)] = 1'b0;
          // A burst of the older command can still wait in the AR register
          if (held != '0) begin
            old_ar = ar_waiting && !i_axi_arready;
          end
          held = held + 1'b1;
        end

        held_r       <= held;
        old_ar_r     <= old_ar;
        beats_r      <= beats;
        requested_r  <= requested;
        received_r   <= received;
        taken_r      <= taken;
        error_r      <= error;
        error_late_r <= error_late;
        abort_r      <= abort;
        watch_r      <= watch;
        watch_seen_r <= watch_seen;
        watch_data_r <= watch_data;
      end
    end

    if (CHECK_READS[r]) begin : g_check
      // A stream holds at most two commands, and a done ends one that it holds
      p_rd_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (!accept || (held_r - CMD_SLOTS_W'(o_rd_done[r]) < CMD_SLOTS_W'(CMD_SLOTS))) &&
          (!o_rd_done[r] || (held_r != '0)));

      // A command taken by an empty stream finds no burst of its ID in the AR register or on
      // the bus, and a second command finds the first one issuing nothing more
      p_rd_start_clean :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !accept || remaining || ((bursts_r == '0) && !ar_waiting));

      p_rd_request_in_command :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !own_ar || ((held_r > CMD_SLOTS_W'(ar_slot)) &&
          (32'(requested_r[ar_slot]) + 32'(ar_beats) <= 32'(beats_r[ar_slot]))));

      // R beats of the ID go to the commands in order, so the second command's beats come
      // only after every beat the first one asked for
      p_rd_beat_in_command :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !own_r || (held_r > CMD_SLOTS_W'(r_slot)) &&
          (received_r[r_slot] < requested_r[r_slot]));

      // Each beat handed over was received for this ID in this command, and is its next one
      p_rd_take_received :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !take || ((held_r > CMD_SLOTS_W'(take_slot)) &&
          (taken_r[take_slot] < received_r[take_slot]) &&
          (taken_r[take_slot] < beats_r[take_slot])));

      if (CHECK_DATA) begin : g_data
        p_rd_watched_beat :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            !(take && (taken_r[take_slot] == watch_r[take_slot])) ||
            (watch_seen_r[take_slot] &&
            (o_rd_data[r][DATA_BITS-1:0] == watch_data_r[take_slot])));
      end

      p_rd_last :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !take || (o_rd_last[r] == (32'(taken_r[take_slot]) + 1 == 32'(beats_r[take_slot]))));

      // Done leaves nothing of the command on the bus, and a clean done delivered every beat
      p_rd_done_drained :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !o_rd_done[r] || ((received_r[0] == requested_r[0]) &&
          ((held_r == CMD_SLOTS_W'(2)) ? !old_ar_r : !ar_waiting)));

      p_rd_done_complete :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(o_rd_done[r] && !error_r[0] && !abort_r[0]) || (taken_r[0] == beats_r[0]));

      // The error flag reports the command's own error responses and nothing else
      p_rd_error_own :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !o_rd_done[r] || (o_rd_err[r] == error_r[0]));

      // Two cycles after an error response the command neither delivers nor asks for more
      p_rd_error_stops :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(error_late_r[take_slot] && take) && !(error_late_r[grant_slot] && rd_grant[r]));
    end
  end

  // WRITE STREAMS
  for (genvar w = 0; w < WR_STREAMS; w++) begin : g_wr
    logic                                           accept;
    logic                                           take;
    logic                                           own_aw;
    logic                                           own_b;
    logic                                           aw_waiting;
    logic                                           remaining;
    logic [CMD_INDEX_W-1:0]                         aw_slot;
    logic [CMD_INDEX_W-1:0]                         b_slot;
    logic [CMD_INDEX_W-1:0]                         open_slot;
    logic [CMD_SLOTS_W-1:0]                         held_r;
    logic                                           old_aw_r;
    logic [  CMD_SLOTS-1:0][CMD_BEATS_W-1:0]        beats_r;
    logic [  CMD_SLOTS-1:0][CMD_BEATS_W-1:0]        taken_r;  // beats taken from the client
    logic [  CMD_SLOTS-1:0][CMD_BEATS_W-1:0]        addressed_r;  // beats of bursts accepted on AW
    logic [  CMD_SLOTS-1:0][     OWED_W-1:0]        owed_r;  // bursts waiting for B
    logic [  CMD_SLOTS-1:0]                         error_r;
    logic [  CMD_SLOTS-1:0]                         error_late_r;
    logic [  CMD_SLOTS-1:0]                         abort_r;

    assign accept = i_wr_cmd_valid[w] && o_wr_cmd_ready[w];
    assign take = i_wr_valid[w] && o_wr_ready[w];
    assign own_aw = aw_handshake && (o_axi_awid == WR_STREAM_ID[w]);
    assign own_b = b_handshake && (i_axi_bid == WR_STREAM_ID[w]);
    assign aw_waiting = o_axi_awvalid && (o_axi_awid == WR_STREAM_ID[w]);
    assign remaining = held_r > CMD_SLOTS_W'(o_wr_done[w]);

    assign aw_slot = CMD_INDEX_W'((held_r == CMD_SLOTS_W'(2)) && !old_aw_r);
    assign open_slot = CMD_INDEX_W'(held_r == CMD_SLOTS_W'(2));
    assign b_slot = CMD_INDEX_W'(owed_r[0] == '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r       <= '0;
        old_aw_r     <= 1'b0;
        beats_r      <= '0;
        taken_r      <= '0;
        addressed_r  <= '0;
        owed_r       <= '0;
        error_r      <= '0;
        error_late_r <= '0;
        abort_r      <= '0;
      end else begin
        logic [CMD_SLOTS-1:0][CMD_BEATS_W-1:0] beats;
        logic [CMD_SLOTS-1:0][CMD_BEATS_W-1:0] taken;
        logic [CMD_SLOTS-1:0][CMD_BEATS_W-1:0] addressed;
        logic [CMD_SLOTS-1:0][OWED_W-1:0] owed;
        logic [CMD_SLOTS-1:0] error;
        logic [CMD_SLOTS-1:0] error_late;
        logic [CMD_SLOTS-1:0] abort;
        logic [CMD_SLOTS_W-1:0] held;
        logic old_aw;

        beats      = beats_r;
        taken      = taken_r;
        addressed  = addressed_r;
        owed       = owed_r;
        error      = error_r;
        error_late = error_r;
        abort      = abort_r;
        held       = held_r;
        old_aw     = old_aw_r;

        if (take) begin
          taken[open_slot] = taken[open_slot] + 1'b1;
        end
        if (own_aw) begin
          addressed[aw_slot] = addressed[aw_slot] + aw_beats;
          owed[aw_slot] = owed[aw_slot] + 1'b1;
          old_aw = 1'b0;
        end
        if (own_b) begin
          owed[b_slot] = owed[b_slot] - 1'b1;
          if (i_axi_bresp[1]) begin
            error[b_slot] = 1'b1;
          end
        end
        if (i_wr_abort[w]) begin
          for (int unsigned s = 0; s < CMD_SLOTS; s++) begin
            if (CMD_SLOTS_W'(s) < held_r) begin
              abort[s] = 1'b1;
            end
          end
        end

        if (o_wr_done[w] && (held_r != '0)) begin
          held = held_r - 1'b1;
          beats[0] = beats[1];
          taken[0] = taken[1];
          addressed[0] = addressed[1];
          owed[0] = owed[1];
          error[0] = error[1];
          error_late[0] = error_late[1];
          abort[0] = abort[1];
          taken[1] = '0;
          addressed[1] = '0;
          owed[1] = '0;
          error[1] = 1'b0;
          error_late[1] = 1'b0;
        end

        if (accept && (held < CMD_SLOTS_W'(CMD_SLOTS))) begin
          beats[CMD_INDEX_W'(held)] = command_beats(i_wr_cmd_addr[w][WORD_OFFSET_W-1:0],
                                                    i_wr_cmd_bytes[w]);
          taken[CMD_INDEX_W'(held)] = '0;
          addressed[CMD_INDEX_W'(held)] = '0;
          owed[CMD_INDEX_W'(held)] = '0;
          error[CMD_INDEX_W'(held)] = 1'b0;
          error_late[CMD_INDEX_W'(held)] = 1'b0;
          abort[CMD_INDEX_W'(held)] = 1'b0;
          if (held != '0) begin
            old_aw = aw_waiting && !i_axi_awready;
          end
          held = held + 1'b1;
        end

        held_r       <= held;
        old_aw_r     <= old_aw;
        beats_r      <= beats;
        taken_r      <= taken;
        addressed_r  <= addressed;
        owed_r       <= owed;
        error_r      <= error;
        error_late_r <= error_late;
        abort_r      <= abort;
      end
    end

    if (CHECK_WRITES[w]) begin : g_check
      p_wr_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (!accept || (held_r - CMD_SLOTS_W'(o_wr_done[w]) < CMD_SLOTS_W'(CMD_SLOTS))) &&
          (!o_wr_done[w] || (held_r != '0)));

      // A command taken by an empty stream finds no response of its ID owed and no burst of
      // its ID in the AW register, and a second one finds every beat of the first one taken
      p_wr_start_clean :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !accept || (remaining ? (taken_r[CMD_INDEX_W'(o_wr_done[w])] ==
          beats_r[CMD_INDEX_W'(o_wr_done[w])]) :
          ((owed_r[0] == '0) && (owed_r[1] == '0) && !aw_waiting)));

      p_wr_take_in_command :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !take || ((held_r != '0) && (taken_r[open_slot] < beats_r[open_slot])));

      // A write address goes out only for beats the client has already handed over
      p_wr_address_buffered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !own_aw || ((held_r > CMD_SLOTS_W'(aw_slot)) &&
          (32'(addressed_r[aw_slot]) + 32'(aw_beats) <= 32'(taken_r[aw_slot]))));

      p_wr_response_in_command :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !own_b || ((held_r > CMD_SLOTS_W'(b_slot)) && (owed_r[b_slot] != '0)));

      // Done waits for the response of every burst of the command
      p_wr_done_answered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !o_wr_done[w] || ((owed_r[0] == '0) &&
          ((held_r == CMD_SLOTS_W'(2)) ? !old_aw_r : !aw_waiting)));

      p_wr_done_complete :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(o_wr_done[w] && !error_r[0] && !abort_r[0]) || (addressed_r[0] == beats_r[0]));

      p_wr_error_own :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !o_wr_done[w] || (o_wr_err[w] == error_r[0]));

      p_wr_error_stops :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(error_late_r[open_slot] && wr_grant[w]));
    end
  end

endmodule

`ifndef FORMAL
bind stn_dma stn_dma_props u_dma_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_rd_cmd_valid(i_rd_cmd_valid),
    .o_rd_cmd_ready(o_rd_cmd_ready),
    .i_rd_cmd_addr (i_rd_cmd_addr),
    .i_rd_cmd_bytes(i_rd_cmd_bytes),
    .o_rd_valid    (o_rd_valid),
    .i_rd_ready    (i_rd_ready),
    .o_rd_data     (o_rd_data),
    .o_rd_last     (o_rd_last),
    .o_rd_done     (o_rd_done),
    .o_rd_err      (o_rd_err),
    .i_rd_abort    (i_rd_abort),
    .rd_grant      (rd_grant),
    .i_wr_cmd_valid(i_wr_cmd_valid),
    .o_wr_cmd_ready(o_wr_cmd_ready),
    .i_wr_cmd_addr (i_wr_cmd_addr),
    .i_wr_cmd_bytes(i_wr_cmd_bytes),
    .i_wr_valid    (i_wr_valid),
    .o_wr_ready    (o_wr_ready),
    .o_wr_done     (o_wr_done),
    .o_wr_err      (o_wr_err),
    .i_wr_abort    (i_wr_abort),
    .wr_grant      (wr_grant),
    .o_axi_awvalid (o_axi_awvalid),
    .i_axi_awready (i_axi_awready),
    .o_axi_awid    (o_axi_awid),
    .o_axi_awlen   (o_axi_awlen),
    .i_axi_bvalid  (i_axi_bvalid),
    .o_axi_bready  (o_axi_bready),
    .i_axi_bid     (i_axi_bid),
    .i_axi_bresp   (i_axi_bresp),
    .o_axi_arvalid (o_axi_arvalid),
    .i_axi_arready (i_axi_arready),
    .o_axi_arid    (o_axi_arid),
    .o_axi_arlen   (o_axi_arlen),
    .i_axi_rvalid  (i_axi_rvalid),
    .o_axi_rready  (o_axi_rready),
    .i_axi_rid     (i_axi_rid),
    .i_axi_rdata   (i_axi_rdata),
    .i_axi_rresp   (i_axi_rresp),
    .i_axi_rlast   (i_axi_rlast)
);
`endif
