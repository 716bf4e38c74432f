// Formal harness of stn_dma between a free AXI4 subordinate and free stream clients.
module stn_dma_formal
  import stn_pkg::*;
  import stn_dma_pkg::*;
#(
    parameter int unsigned RD_DEPTH = 16,  // beats of every read buffer
    parameter bit FULL_SIZE = 1'b0,  // product buffer sizes instead of RD_DEPTH and WR_DEPTH
    parameter bit SMALL_READS = 1'b0,  // RD_DEPTH for the read buffers even with FULL_SIZE
    parameter int unsigned WR_DEPTH = 16,  // beats of every write buffer
    parameter int unsigned CMD_BYTES_MAX = 65535,  // largest command the clients give
    parameter bit [RD_STREAMS-1:0] CHECK_READS = '1,  // read streams checked
    parameter bit [WR_STREAMS-1:0] CHECK_WRITES = '1,  // write streams checked
    parameter bit CHECK_DATA = 1'b1,  // watched read beat compared by the checker
    parameter int unsigned DATA_BITS = 1,  // lanes compared
    parameter bit OUTSTANDING_LEMMAS = 1'b0,  // invariants for induction of the read count
    parameter bit [RD_STREAMS-1:0] READ_LEMMAS = '0,  // and per read stream
    parameter bit [WR_STREAMS-1:0] WRITE_LEMMAS = '0,  // and per write stream
    parameter bit DATA_LEMMAS = 1'b0,  // where the watched read beat is held
    parameter bit COVERS = 1'b0,
    parameter bit QUEUE_COVERS = 1'b0  // command queue cases within a bounded task's depth
) (
    input logic i_clk,

    // Stream clients
    input logic [RD_STREAMS-1:0]                  i_rd_cmd_valid,
    input logic [RD_STREAMS-1:0][ AXI_ADDR_W-1:0] i_rd_cmd_addr,
    input logic [RD_STREAMS-1:0][DMA_BYTES_W-1:0] i_rd_cmd_bytes,
    input logic [RD_STREAMS-1:0]                  i_rd_ready,
    input logic [RD_STREAMS-1:0]                  i_rd_abort,
    input logic [WR_STREAMS-1:0]                  i_wr_cmd_valid,
    input logic [WR_STREAMS-1:0][ AXI_ADDR_W-1:0] i_wr_cmd_addr,
    input logic [WR_STREAMS-1:0][DMA_BYTES_W-1:0] i_wr_cmd_bytes,
    input logic [WR_STREAMS-1:0]                  i_wr_valid,
    input logic [WR_STREAMS-1:0][ AXI_DATA_W-1:0] i_wr_data,
    input logic [WR_STREAMS-1:0]                  i_wr_abort,

    // AXI4 subordinate
    input logic                  i_axi_awready,
    input logic                  i_axi_wready,
    input logic                  i_axi_bvalid,
    input logic [  AXI_ID_W-1:0] i_axi_bid,
    input logic [           1:0] i_axi_bresp,
    input logic                  i_axi_arready,
    input logic                  i_axi_rvalid,
    input logic [  AXI_ID_W-1:0] i_axi_rid,
    input logic [AXI_DATA_W-1:0] i_axi_rdata,
    input logic [           1:0] i_axi_rresp,
    input logic                  i_axi_rlast
);

  localparam int unsigned QUEUE_DEPTH = READS_OUTSTANDING;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned OWED_W = 6;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  localparam int unsigned RD_DEPTH_ALL[RD_STREAMS] = FULL_SIZE && !SMALL_READS ? RD_BUFFER_BEATS : '{
      RD_DEPTH,
      RD_DEPTH,
      RD_DEPTH
  };
  localparam int unsigned WR_DEPTH_ALL[WR_STREAMS] = FULL_SIZE ? WR_BUFFER_BEATS : '{
      WR_DEPTH,
      WR_DEPTH,
      WR_DEPTH
  };

  // RESET
  // The block and its peers leave reset together after the first cycle
  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  // DEVICE
  logic [RD_STREAMS-1:0] o_rd_cmd_ready;
  logic [RD_STREAMS-1:0] o_rd_valid;
  logic [RD_STREAMS-1:0][AXI_DATA_W-1:0] o_rd_data;
  logic [RD_STREAMS-1:0] o_rd_last;
  logic [RD_STREAMS-1:0] o_rd_done;
  logic [RD_STREAMS-1:0] o_rd_err;
  logic [WR_STREAMS-1:0] o_wr_cmd_ready;
  logic [WR_STREAMS-1:0] o_wr_ready;
  logic [WR_STREAMS-1:0] o_wr_done;
  logic [WR_STREAMS-1:0] o_wr_err;
  logic o_axi_awvalid;
  logic [AXI_ID_W-1:0] o_axi_awid;
  logic [AXI_ADDR_W-1:0] o_axi_awaddr;
  logic [AXI_LEN_W-1:0] o_axi_awlen;
  logic o_axi_wvalid;
  logic [AXI_DATA_W-1:0] o_axi_wdata;
  logic [AXI_STRB_W-1:0] o_axi_wstrb;
  logic o_axi_wlast;
  logic o_axi_bready;
  logic o_axi_arvalid;
  logic [AXI_ID_W-1:0] o_axi_arid;
  logic [AXI_ADDR_W-1:0] o_axi_araddr;
  logic [AXI_LEN_W-1:0] o_axi_arlen;
  logic o_axi_rready;

  stn_dma #(
      .RD_BUFFER_DEPTH(RD_DEPTH_ALL),
      .WR_BUFFER_DEPTH(WR_DEPTH_ALL)
  ) u_dma (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n_r),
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
      .i_wr_cmd_valid(i_wr_cmd_valid),
      .o_wr_cmd_ready(o_wr_cmd_ready),
      .i_wr_cmd_addr (i_wr_cmd_addr),
      .i_wr_cmd_bytes(i_wr_cmd_bytes),
      .i_wr_valid    (i_wr_valid),
      .o_wr_ready    (o_wr_ready),
      .i_wr_data     (i_wr_data),
      .o_wr_done     (o_wr_done),
      .o_wr_err      (o_wr_err),
      .i_wr_abort    (i_wr_abort),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (),
      .o_axi_awburst (),
      .o_axi_awcache (),
      .o_axi_awprot  (),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (),
      .o_axi_arburst (),
      .o_axi_arcache (),
      .o_axi_arprot  (),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast)
  );

  // CLIENTS
  // Commands of 1 to CMD_BYTES_MAX bytes at any address, everything else free
  for (genvar r = 0; r < RD_STREAMS; r++) begin : g_rd_client
    always_comb begin
      if (i_rd_cmd_valid[r]) begin
        assume (i_rd_cmd_bytes[r] != '0 && 32'(i_rd_cmd_bytes[r]) <= CMD_BYTES_MAX);
      end
    end
  end

  for (genvar w = 0; w < WR_STREAMS; w++) begin : g_wr_client
    always_comb begin
      if (i_wr_cmd_valid[w]) begin
        assume (i_wr_cmd_bytes[w] != '0 && 32'(i_wr_cmd_bytes[w]) <= CMD_BYTES_MAX);
      end
    end
  end

  // READ SUBORDINATE
  // Per ID, the lengths of accepted bursts in order; R beats of an ID follow them, and IDs
  // interleave freely.
  logic [RD_STREAMS-1:0] r_id_match;
  logic [RD_STREAMS-1:0] r_id_ready;  // an accepted burst waits for beats
  logic [RD_STREAMS-1:0] r_id_last;  // the next beat ends its burst

  for (genvar r = 0; r < RD_STREAMS; r++) begin : g_rd_bursts
    logic [AXI_LEN_W-1:0] length_r[QUEUE_DEPTH];
    logic [QUEUE_W-1:0] head_r;
    logic [QUEUE_W-1:0] tail_r;
    logic [QUEUE_W:0] count_r;
    logic [AXI_LEN_W-1:0] beat_r;
    logic push;
    logic pop;
    logic beat;

    assign r_id_match[r] = i_axi_rid == RD_STREAM_ID[r];
    assign push = o_axi_arvalid && i_axi_arready && (o_axi_arid == RD_STREAM_ID[r]);
    assign beat = i_axi_rvalid && o_axi_rready && r_id_match[r];
    assign pop = beat && i_axi_rlast;
    assign r_id_ready[r] = count_r != '0;
    assign r_id_last[r] = beat_r == length_r[head_r];

    // Beats still to come for this ID
    logic [31:0] beats_owed;

    always_comb begin
      beats_owed = '0;
      for (int unsigned k = 0; k < QUEUE_DEPTH; k++) begin
        if (k < 32'(count_r)) begin
          beats_owed = beats_owed + 32'(length_r[QUEUE_W'(32'(head_r)+k)]) + 1;
        end
      end
      if (count_r != '0) begin
        beats_owed = beats_owed - 32'(beat_r);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        head_r  <= '0;
        tail_r  <= '0;
        count_r <= '0;
        beat_r  <= '0;
      end else begin
        if (push) begin
          length_r[tail_r] <= o_axi_arlen;
          tail_r <= tail_r + 1'b1;
        end
        if (pop) begin
          head_r <= head_r + 1'b1;
        end
        count_r <= count_r + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(pop);
        if (beat) begin
          beat_r <= i_axi_rlast ? '0 : beat_r + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (!rst_n_r) begin
      assume (!i_axi_rvalid && !i_axi_bvalid);
    end
    if (i_axi_rvalid) begin
      assume ((r_id_match & r_id_ready) != '0);
      assume (i_axi_rlast == |(r_id_match & r_id_last));
      assume (i_axi_rresp != RESP_EXOKAY);
    end
  end

  // WRITE SUBORDINATE
  // A response may come for any ID with an accepted burst, in any order across IDs. It is not
  // held back until the burst's last W beat, so the harness allows more than AXI4 does.
  logic [WR_STREAMS-1:0] b_id_match;
  logic [WR_STREAMS-1:0] b_id_ready;

  for (genvar w = 0; w < WR_STREAMS; w++) begin : g_wr_bursts
    logic [OWED_W-1:0] owed_r;
    logic push;
    logic pop;

    assign b_id_match[w] = i_axi_bid == WR_STREAM_ID[w];
    assign push = o_axi_awvalid && i_axi_awready && (o_axi_awid == WR_STREAM_ID[w]);
    assign pop = i_axi_bvalid && o_axi_bready && b_id_match[w];
    assign b_id_ready[w] = owed_r != '0;

    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        owed_r <= '0;
      end else begin
        owed_r <= owed_r + OWED_W'(push) - OWED_W'(pop);
      end
    end
  end

  always_comb begin
    if (i_axi_bvalid) begin
      assume ((b_id_match & b_id_ready) != '0);
      assume (i_axi_bresp != RESP_EXOKAY);
    end
  end

  // LEMMAS
  // The design's count runs from grant to the registered RLAST, so it leads the bus count by the
  // burst in the AR register and trails it by the RLAST in the R register.
  logic [31:0] queued_reads;

  assign queued_reads = 32'(g_rd_bursts[0].count_r) + 32'(g_rd_bursts[1].count_r) +
      32'(g_rd_bursts[2].count_r);

  if (OUTSTANDING_LEMMAS || READ_LEMMAS != '0 || WRITE_LEMMAS != '0) begin : g_lemmas
    always_comb begin
      if (rst_n_r) begin
        assert (32'(u_dma.reads_outstanding_r) <= READS_OUTSTANDING);
        assert (32'(u_dma.reads_outstanding_r) == 32'(u_props.reads_r) + 32'(o_axi_arvalid) +
                32'(u_dma.r_valid_r && u_dma.r_last_r));
        assert (queued_reads == 32'(u_props.reads_r));
        assert (!o_axi_arvalid || 32'(o_axi_arlen) < BURST_BEATS_MAX);
        assert (!o_axi_arvalid || (o_axi_arid == RD_STREAM_ID[0]) ||
                (o_axi_arid == RD_STREAM_ID[1]) || (o_axi_arid == RD_STREAM_ID[2]));
      end
    end
  end

  // Slot k of a stream's queue is slot k + done of the checker, which ends a command in the cycle
  // after the design has shifted it out.
  for (genvar r = 0; r < RD_STREAMS; r++) begin : g_rd_lemmas
    if (READ_LEMMAS[r]) begin : g_stream
      logic pending_ar;
      logic pending_r;
      logic [31:0] pending_ar_beats;
      logic [31:0] buffered;
      logic [31:0] done;
      logic [31:0] held;
      logic [31:0] ar_slot;  // checker slot of a burst in the AR register
      logic [CMD_SLOTS-1:0][31:0] ar_beats;  // beats in the AR register, by design slot
      logic [CMD_SLOTS-1:0] r_beat;  // a beat in the R register, by design slot

      assign pending_ar = u_dma.ar_valid_r && (u_dma.ar_id_r == RD_STREAM_ID[r]);
      assign pending_r = u_dma.r_valid_r && (u_dma.r_id_r == RD_STREAM_ID[r]);
      assign pending_ar_beats = pending_ar ? 32'(u_dma.ar_len_r) + 1 : 0;
      assign buffered = 32'(u_dma.g_rd_stream[r].u_rd_stream.u_buffer.stored_r) +
          32'(u_dma.g_rd_stream[r].u_rd_stream.u_buffer.read_pending_r) +
          32'(u_dma.g_rd_stream[r].u_rd_stream.u_buffer.staged_r);
      assign done = 32'(u_dma.g_rd_stream[r].u_rd_stream.done_r);
      assign held = 32'(u_dma.g_rd_stream[r].u_rd_stream.held_r);
      assign ar_slot = 32'(u_props.g_rd[r].ar_slot);

      always_comb begin
        for (int unsigned k = 0; k < CMD_SLOTS; k++) begin
          ar_beats[k] = (ar_slot == k + done) ? pending_ar_beats : 0;
        end
        r_beat[0] = pending_r && (u_dma.g_rd_stream[r].u_rd_stream.owed_r[0] != '0);
        r_beat[1] = pending_r && (u_dma.g_rd_stream[r].u_rd_stream.owed_r[0] == '0);
      end

      always_comb begin
        if (rst_n_r) begin
          // Environment
          assert (32'(g_rd_bursts[r].count_r) <= QUEUE_DEPTH);
          assert (g_rd_bursts[r].count_r == (QUEUE_W + 1)'(u_props.g_rd[r].bursts_r));
          assert ((g_rd_bursts[r].count_r == '0) == (g_rd_bursts[r].beats_owed == 0));
          assert (g_rd_bursts[r].count_r == '0 ? g_rd_bursts[r].beat_r == '0 :
                  g_rd_bursts[r].beat_r <= g_rd_bursts[r].length_r[g_rd_bursts[r].head_r]);
          assert (g_rd_bursts[r].tail_r == QUEUE_W'(32'(g_rd_bursts[r].head_r) +
                  32'(g_rd_bursts[r].count_r)));
          for (int unsigned k = 0; k < QUEUE_DEPTH; k++) begin
            assert (k >= 32'(g_rd_bursts[r].count_r) ||
                    32'(g_rd_bursts[r].length_r[QUEUE_W'(32'(g_rd_bursts[r].head_r) + k)]) <
                    BURST_BEATS_MAX);
          end

          // Buffer
          assert (u_dma.g_rd_stream[r].u_rd_stream.u_buffer.staged_r <= 2'd2);
          assert (!u_dma.g_rd_stream[r].u_rd_stream.u_buffer.read_pending_r ||
                  u_dma.g_rd_stream[r].u_rd_stream.u_buffer.staged_r <= 2'd1);
          assert (32'(u_dma.g_rd_stream[r].u_rd_stream.u_buffer.stored_r) <= RD_DEPTH_ALL[r]);
          assert (buffered <= RD_DEPTH_ALL[r]);

          // Credits cover the buffer and every beat asked for and not yet stored
          assert (32'(u_dma.g_rd_stream[r].u_rd_stream.credit_r) + buffered +
                  g_rd_bursts[r].beats_owed + pending_ar_beats + 32'(pending_r) ==
                  RD_DEPTH_ALL[r]);
          assert (32'(u_dma.g_rd_stream[r].u_rd_stream.credit_r) +
                  32'(u_dma.g_rd_stream[r].u_rd_stream.due_r[0]) +
                  32'(u_dma.g_rd_stream[r].u_rd_stream.due_r[1]) == RD_DEPTH_ALL[r]);

          // Queue
          assert (held + done <= CMD_SLOTS);
          assert (32'(u_props.g_rd[r].held_r) == held + done);
          // Slot 1 receives beats only once slot 0 has received all it asked for
          assert (u_dma.g_rd_stream[r].u_rd_stream.due_r[1] ==
                  u_dma.g_rd_stream[r].u_rd_stream.owed_r[1] ||
                  u_dma.g_rd_stream[r].u_rd_stream.owed_r[0] == '0);
          assert (!u_dma.g_rd_stream[r].u_rd_stream.issuing_r || held != 0);
          assert (!u_props.g_rd[r].old_ar_r || (pending_ar && u_props.g_rd[r].held_r == 2'd2));
          for (int unsigned k = 0; k < CMD_SLOTS; k++) begin
            if (k >= held) begin
              assert (u_dma.g_rd_stream[r].u_rd_stream.due_r[k] == '0);
              assert (u_dma.g_rd_stream[r].u_rd_stream.owed_r[k] == '0);
              assert (!u_dma.g_rd_stream[r].u_rd_stream.stop_r[k]);
              assert (!u_dma.g_rd_stream[r].u_rd_stream.err_r[k]);
              assert (ar_beats[k] == 0);
            end else begin
              // Beats of the slot asked for and not yet received, and not yet popped
              assert (32'(u_props.g_rd[r].received_r[k+done]) +
                      32'(u_dma.g_rd_stream[r].u_rd_stream.owed_r[k]) ==
                      32'(u_props.g_rd[r].requested_r[k+done]) + ar_beats[k] + 32'(r_beat[k]));
              assert (u_dma.g_rd_stream[r].u_rd_stream.owed_r[k] <=
                      u_dma.g_rd_stream[r].u_rd_stream.due_r[k]);
              assert (32'(u_props.g_rd[r].requested_r[k+done]) + ar_beats[k] <=
                      32'(u_props.g_rd[r].beats_r[k+done]));
              assert (u_props.g_rd[r].taken_r[k+done] <= u_props.g_rd[r].received_r[k+done]);
              if (!u_dma.g_rd_stream[r].u_rd_stream.stop_r[k]) begin
                assert (32'(u_props.g_rd[r].taken_r[k+done]) +
                        32'(u_dma.g_rd_stream[r].u_rd_stream.due_r[k]) ==
                        32'(u_props.g_rd[r].requested_r[k+done]) + ar_beats[k]);
                assert (!u_dma.g_rd_stream[r].u_rd_stream.err_r[k]);
                assert (!u_props.g_rd[r].error_late_r[k+done]);
                assert (!u_props.g_rd[r].abort_r[k+done]);
              end
              assert (u_props.g_rd[r].error_r[k+done] ==
                      (u_dma.g_rd_stream[r].u_rd_stream.err_r[k] ||
                      (r_beat[k] && u_dma.r_err_r)));
              assert (!u_dma.g_rd_stream[r].u_rd_stream.stop_r[k] ||
                      u_props.g_rd[r].error_r[k+done] || u_props.g_rd[r].abort_r[k+done]);
              // Every slot but the one issuing has asked for all its beats unless it was ended
              if (!(u_dma.g_rd_stream[r].u_rd_stream.issuing_r && k + 1 == held) &&
                  !u_dma.g_rd_stream[r].u_rd_stream.stop_r[k]) begin
                assert (32'(u_props.g_rd[r].requested_r[k+done]) + ar_beats[k] ==
                        32'(u_props.g_rd[r].beats_r[k+done]));
              end
            end
          end
          if (held != 0) begin
            if (!u_dma.g_rd_stream[r].u_rd_stream.stop_r[0]) begin
              assert (32'(u_props.g_rd[r].taken_r[done]) +
                      32'(u_dma.g_rd_stream[r].u_rd_stream.deliver_left_r) ==
                      32'(u_props.g_rd[r].beats_r[done]));
            end
          end
          // Received beats not yet popped wait in the buffer, those of slot 0 in front
          assert (buffered == 32'(u_dma.g_rd_stream[r].u_rd_stream.due_r[0]) -
                  32'(u_dma.g_rd_stream[r].u_rd_stream.owed_r[0]) +
                  32'(u_dma.g_rd_stream[r].u_rd_stream.due_r[1]) -
                  32'(u_dma.g_rd_stream[r].u_rd_stream.owed_r[1]));
          // The subordinate owes the beats of slot 0 before those of slot 1
          assert (g_rd_bursts[r].beats_owed ==
                  32'(u_props.g_rd[r].requested_r[0]) - 32'(u_props.g_rd[r].received_r[0]) +
                  32'(u_props.g_rd[r].requested_r[1]) - 32'(u_props.g_rd[r].received_r[1]));
          assert (u_props.g_rd[r].received_r[1] == '0 ||
                  u_props.g_rd[r].received_r[0] == u_props.g_rd[r].requested_r[0]);
          assert (u_props.g_rd[r].requested_r[1] == '0 || !u_props.g_rd[r].old_ar_r);
          assert (u_props.g_rd[r].held_r == 2'd2 || (u_props.g_rd[r].requested_r[1] == '0 &&
                  u_props.g_rd[r].received_r[1] == '0 && u_props.g_rd[r].taken_r[1] == '0));
          assert (u_props.g_rd[r].held_r != '0 || (u_props.g_rd[r].requested_r[0] == '0 &&
                  u_props.g_rd[r].received_r[0] == '0 && u_props.g_rd[r].taken_r[0] == '0));
          if (held == 2) begin
            assert (u_dma.g_rd_stream[r].u_rd_stream.next_beats_r ==
                    u_props.g_rd[r].beats_r[1+done]);
            // Slot 1 hands over nothing before the done of slot 0
            assert (u_props.g_rd[r].taken_r[1] == '0);
          end
          if (u_dma.g_rd_stream[r].u_rd_stream.issuing_r) begin
            assert (32'(u_dma.g_rd_stream[r].u_rd_stream.issue_left_r) +
                    32'(u_props.g_rd[r].requested_r[held-1+done]) + ar_beats[held-1] ==
                    32'(u_props.g_rd[r].beats_r[held-1+done]));
            assert (u_dma.g_rd_stream[r].u_rd_stream.issue_left_r != '0);
          end
          if (u_dma.g_rd_stream[r].u_rd_stream.done_r) begin
            assert (u_props.g_rd[r].held_r != '0);
            assert (u_dma.g_rd_stream[r].u_rd_stream.done_err_r == u_props.g_rd[r].error_r[0]);
            assert (u_props.g_rd[r].received_r[0] == u_props.g_rd[r].requested_r[0]);
            assert (ar_slot != 0 || !pending_ar);
            assert (u_props.g_rd[r].error_r[0] || u_props.g_rd[r].abort_r[0] ||
                    u_props.g_rd[r].taken_r[0] == u_props.g_rd[r].beats_r[0]);
          end
        end
      end

      // Watched beat
      // The watched beat of a command, once received, sits at its place in the delivery order:
      // the output stage, the RAM read register, the RAM from the read address on, or the R
      // register. The beats of slot 0 still in the buffer come ahead of those of slot 1.
      if (DATA_LEMMAS) begin : g_data
        localparam int unsigned ADDR_W = $clog2(RD_DEPTH_ALL[r]);
        localparam bit MACRO = RD_DEPTH_ALL[r] * AXI_DATA_W > stn_prim_pkg::FLOP_RAM_MAX_BITS;

        // The macro row select has no reset. A buffer of one row sets it to zero at every read.
        if (MACRO) begin : g_row
          always_comb begin
            if (rst_n_r && u_dma.g_rd_stream[r].u_rd_stream.u_buffer.read_pending_r) begin
              assert (u_dma.g_rd_stream[r].u_rd_stream.u_buffer.u_ram.g_macro.read_row_r == '0);
            end
          end
        end

        for (genvar k = 0; k < CMD_SLOTS; k++) begin : g_slot
          logic [31:0] place;
          logic [31:0] staged;
          logic [31:0] in_ram;
          logic [ADDR_W-1:0] ram_addr;
          logic [AXI_DATA_W-1:0] ram_rdata;  // RAM read register
          logic [AXI_DATA_W-1:0] ram_word;  // RAM word at the watched beat's place
          logic [AXI_DATA_W-1:0] held_data;

          assign place = 32'(u_props.g_rd[r].watch_r[k+done]) -
              32'(u_props.g_rd[r].taken_r[k+done]) + ((k == 0) ? 0 :
              32'(u_dma.g_rd_stream[r].u_rd_stream.due_r[0]) -
              32'(u_dma.g_rd_stream[r].u_rd_stream.owed_r[0]));
          assign staged = 32'(u_dma.g_rd_stream[r].u_rd_stream.u_buffer.staged_r);
          assign in_ram = place - staged -
              32'(u_dma.g_rd_stream[r].u_rd_stream.u_buffer.read_pending_r);
          assign ram_addr = ADDR_W'(32'(u_dma.g_rd_stream[r].u_rd_stream.u_buffer.read_addr_r) +
                                    in_ram);

          // Lane 0 of a macro buffer sits in its first column
          if (MACRO) begin : g_macro
            assign ram_rdata = AXI_DATA_W'(u_dma.g_rd_stream[r].u_rd_stream.u_buffer.u_ram.g_macro.
                g_row[0].g_column[0].u_tile.g_256x32.u_macro.B_DOUT);
            assign ram_word = AXI_DATA_W'(u_dma.g_rd_stream[r].u_rd_stream.u_buffer.u_ram.g_macro.
                g_row[0].g_column[0].u_tile.g_256x32.u_macro.memory[8'(ram_addr)]);
          end else begin : g_array
            assign ram_rdata = u_dma.g_rd_stream[r].u_rd_stream.u_buffer.u_ram.g_array.rdata_r;
            assign ram_word = u_dma.g_rd_stream[r].u_rd_stream.u_buffer.u_ram.g_array.memory[
                ram_addr];
          end

          always_comb begin
            if (place < staged) begin
              held_data = place == 0 ? u_dma.g_rd_stream[r].u_rd_stream.u_buffer.head_r :
                  u_dma.g_rd_stream[r].u_rd_stream.u_buffer.tail_r;
            end else if (u_dma.g_rd_stream[r].u_rd_stream.u_buffer.read_pending_r &&
                         place == staged) begin
              held_data = ram_rdata;
            end else if (in_ram < 32'(u_dma.g_rd_stream[r].u_rd_stream.u_buffer.stored_r)) begin
              held_data = ram_word;
            end else begin
              held_data = u_dma.r_data_r;
            end
          end

          always_comb begin
            if (rst_n_r && k < held) begin
              assert (u_props.g_rd[r].watch_seen_r[k+done] ==
                      (u_props.g_rd[r].received_r[k+done] > u_props.g_rd[r].watch_r[k+done]));
              if (!u_dma.g_rd_stream[r].u_rd_stream.stop_r[k] &&
                  u_props.g_rd[r].watch_seen_r[k+done] &&
                  u_props.g_rd[r].taken_r[k+done] <= u_props.g_rd[r].watch_r[k+done]) begin
                assert (held_data[DATA_BITS-1:0] == u_props.g_rd[r].watch_data_r[k+done]);
              end
            end
          end
        end

        always_comb begin
          if (rst_n_r) begin
            assert (u_dma.g_rd_stream[r].u_rd_stream.u_buffer.write_addr_r == ADDR_W'(
                    32'(u_dma.g_rd_stream[r].u_rd_stream.u_buffer.read_addr_r) +
                    32'(u_dma.g_rd_stream[r].u_rd_stream.u_buffer.stored_r)));
          end
        end
      end
    end
  end

  // Bursts of each write stream in the W order queue, and their beats not yet sent
  logic [WR_STREAMS-1:0][31:0] order_entries;
  logic [WR_STREAMS-1:0][31:0] order_beats;

  always_comb begin
    order_entries = '0;
    order_beats   = '0;
    for (int unsigned k = 0; k < W_ORDER_DEPTH; k++) begin
      for (int unsigned w = 0; w < WR_STREAMS; w++) begin
        if (k < 32'(u_dma.u_w_order.count_r) && u_dma.u_w_order.entry_r[3'(32'(
                u_dma.u_w_order.read_index_r) + k)][BURST_W+:STREAM_INDEX_W] ==
                STREAM_INDEX_W'(w)) begin
          order_entries[w] = order_entries[w] + 1;
          order_beats[w] = order_beats[w] + 32'(u_dma.u_w_order.entry_r[3'(32'(
              u_dma.u_w_order.read_index_r) + k)][BURST_W-1:0]);
        end
      end
    end
    if (u_dma.u_w_order.count_r != '0) begin
      order_beats[u_dma.w_stream] = order_beats[u_dma.w_stream] - 32'(u_dma.w_count_r);
    end
  end

  if (WRITE_LEMMAS != '0) begin : g_wr_lemmas
    for (genvar w = 0; w < WR_STREAMS; w++) begin : g_stream
      logic pending_aw;
      logic pending_b;
      logic [31:0] pending_aw_beats;
      logic [31:0] buffered;
      logic [31:0] done;
      logic [31:0] held;
      logic [31:0] aw_slot;
      logic [31:0] open_slot;
      logic open_stopped;
      logic [CMD_SLOTS-1:0][31:0] aw_beats;  // beats in the AW register, by design slot
      logic [CMD_SLOTS-1:0] b_answer;  // a response in the B register, by design slot

      assign pending_aw = u_dma.aw_valid_r && (u_dma.aw_id_r == WR_STREAM_ID[w]);
      assign pending_b = u_dma.b_valid_r && (u_dma.b_id_r == WR_STREAM_ID[w]);
      assign pending_aw_beats = pending_aw ? 32'(u_dma.aw_len_r) + 1 : 0;
      assign buffered = 32'(u_dma.g_wr_stream[w].u_wr_stream.u_buffer.stored_r) +
          32'(u_dma.g_wr_stream[w].u_wr_stream.u_buffer.read_pending_r) +
          32'(u_dma.g_wr_stream[w].u_wr_stream.u_buffer.staged_r);
      assign done = 32'(u_dma.g_wr_stream[w].u_wr_stream.done_r);
      assign held = 32'(u_dma.g_wr_stream[w].u_wr_stream.held_r);
      assign aw_slot = 32'(u_props.g_wr[w].aw_slot);
      assign open_slot = (held == 2) ? 1 : 0;
      assign open_stopped = u_dma.g_wr_stream[w].u_wr_stream.open_r &&
          u_dma.g_wr_stream[w].u_wr_stream.stop_r[open_slot];

      always_comb begin
        for (int unsigned k = 0; k < CMD_SLOTS; k++) begin
          aw_beats[k] = (aw_slot == k + done && pending_aw) ? pending_aw_beats : 0;
        end
        b_answer[0] = pending_b && (u_dma.g_wr_stream[w].u_wr_stream.unanswered_r[0] != '0);
        b_answer[1] = pending_b && (u_dma.g_wr_stream[w].u_wr_stream.unanswered_r[0] == '0);
      end

      always_comb begin
        if (rst_n_r && WRITE_LEMMAS[w]) begin
          assert (u_dma.g_wr_stream[w].u_wr_stream.u_buffer.staged_r <= 2'd2);
          assert (!u_dma.g_wr_stream[w].u_wr_stream.u_buffer.read_pending_r ||
                  u_dma.g_wr_stream[w].u_wr_stream.u_buffer.staged_r <= 2'd1);
          assert (32'(u_dma.g_wr_stream[w].u_wr_stream.u_buffer.stored_r) <= WR_DEPTH_ALL[w]);
          assert (32'(g_wr_bursts[w].owed_r) == 32'(u_props.g_wr[w].owed_r[0]) +
                  32'(u_props.g_wr[w].owed_r[1]));
          assert (32'(u_dma.g_wr_stream[w].u_wr_stream.responses_r) ==
                  32'(g_wr_bursts[w].owed_r) + 32'(pending_aw) + 32'(pending_b));
          assert (32'(u_dma.g_wr_stream[w].u_wr_stream.queued_r) == order_entries[w]);
          assert (32'(u_dma.g_wr_stream[w].u_wr_stream.unanswered_r[0]) +
                  32'(u_dma.g_wr_stream[w].u_wr_stream.unanswered_r[1]) ==
                  32'(u_dma.g_wr_stream[w].u_wr_stream.responses_r));
          assert (32'(u_dma.g_wr_stream[w].u_wr_stream.unsent_r[0]) +
                  32'(u_dma.g_wr_stream[w].u_wr_stream.unsent_r[1]) ==
                  32'(u_dma.g_wr_stream[w].u_wr_stream.queued_r));
          assert (order_beats[w] <= buffered);

          // Queue
          assert (held + done <= CMD_SLOTS);
          assert (32'(u_props.g_wr[w].held_r) == held + done);
          assert (!u_dma.g_wr_stream[w].u_wr_stream.open_r || held != 0);
          assert (!u_props.g_wr[w].old_aw_r || (pending_aw && u_props.g_wr[w].held_r == 2'd2));
          // A burst of slot 1 goes out only after the last one of slot 0
          assert (!u_props.g_wr[w].old_aw_r || (u_props.g_wr[w].addressed_r[1] == '0 &&
                  u_props.g_wr[w].owed_r[1] == '0));
          assert (u_props.g_wr[w].held_r == 2'd2 || (u_props.g_wr[w].addressed_r[1] == '0 &&
                  u_props.g_wr[w].owed_r[1] == '0 && u_props.g_wr[w].taken_r[1] == '0));
          assert (u_props.g_wr[w].held_r != '0 || (u_props.g_wr[w].addressed_r[0] == '0 &&
                  u_props.g_wr[w].owed_r[0] == '0 && u_props.g_wr[w].taken_r[0] == '0));
          if (!u_dma.g_wr_stream[w].u_wr_stream.open_r) begin
            assert (order_beats[w] == buffered);
          end
          if (u_dma.g_wr_stream[w].u_wr_stream.open_r && !open_stopped) begin
            assert (32'(u_dma.g_wr_stream[w].u_wr_stream.unclaimed_r) + order_beats[w] ==
                    buffered);
          end
          for (int unsigned k = 0; k < CMD_SLOTS; k++) begin
            if (k >= held) begin
              assert (u_dma.g_wr_stream[w].u_wr_stream.unanswered_r[k] == '0);
              assert (u_dma.g_wr_stream[w].u_wr_stream.unsent_r[k] == '0);
              assert (!u_dma.g_wr_stream[w].u_wr_stream.stop_r[k]);
              assert (!u_dma.g_wr_stream[w].u_wr_stream.err_r[k]);
              assert (aw_beats[k] == 0);
            end else begin
              assert (32'(u_dma.g_wr_stream[w].u_wr_stream.unanswered_r[k]) ==
                      32'(u_props.g_wr[w].owed_r[k+done]) + 32'(aw_beats[k] != 0) +
                      32'(b_answer[k]));
              assert (32'(u_props.g_wr[w].taken_r[k+done]) >=
                      32'(u_props.g_wr[w].addressed_r[k+done]) + aw_beats[k]);
              assert (u_props.g_wr[w].taken_r[k+done] <= u_props.g_wr[w].beats_r[k+done]);
              assert (u_props.g_wr[w].error_r[k+done] ==
                      (u_dma.g_wr_stream[w].u_wr_stream.err_r[k] ||
                      (b_answer[k] && u_dma.b_err_r)));
              assert (!u_dma.g_wr_stream[w].u_wr_stream.stop_r[k] ||
                      u_props.g_wr[w].error_r[k+done] || u_props.g_wr[w].abort_r[k+done]);
              if (!u_dma.g_wr_stream[w].u_wr_stream.stop_r[k]) begin
                assert (!u_dma.g_wr_stream[w].u_wr_stream.err_r[k]);
                assert (!u_props.g_wr[w].error_late_r[k+done]);
                assert (!u_props.g_wr[w].abort_r[k+done]);
              end
              if (!(u_dma.g_wr_stream[w].u_wr_stream.open_r && k + 1 == held)) begin
                assert (u_props.g_wr[w].taken_r[k+done] == u_props.g_wr[w].beats_r[k+done]);
                if (!u_dma.g_wr_stream[w].u_wr_stream.stop_r[k]) begin
                  assert (32'(u_props.g_wr[w].addressed_r[k+done]) + aw_beats[k] ==
                          32'(u_props.g_wr[w].beats_r[k+done]));
                end
              end
            end
          end
          if (u_dma.g_wr_stream[w].u_wr_stream.open_r) begin
            assert (32'(u_dma.g_wr_stream[w].u_wr_stream.accept_left_r) +
                    32'(u_props.g_wr[w].taken_r[open_slot+done]) ==
                    32'(u_props.g_wr[w].beats_r[open_slot+done]));
            assert (32'(u_dma.g_wr_stream[w].u_wr_stream.issue_left_r) +
                    32'(u_props.g_wr[w].addressed_r[open_slot+done]) + aw_beats[open_slot] ==
                    32'(u_props.g_wr[w].beats_r[open_slot+done]));
            if (!open_stopped) begin
              assert (u_dma.g_wr_stream[w].u_wr_stream.issue_left_r != '0);
              assert (32'(u_props.g_wr[w].taken_r[open_slot+done]) ==
                      32'(u_dma.g_wr_stream[w].u_wr_stream.unclaimed_r) +
                      32'(u_props.g_wr[w].addressed_r[open_slot+done]) + aw_beats[open_slot]);
            end
          end
          if (u_dma.g_wr_stream[w].u_wr_stream.done_r) begin
            assert (u_props.g_wr[w].held_r != '0);
            assert (u_dma.g_wr_stream[w].u_wr_stream.done_err_r == u_props.g_wr[w].error_r[0]);
            assert (u_props.g_wr[w].owed_r[0] == '0);
            assert (aw_slot != 0 || !pending_aw);
            assert (u_props.g_wr[w].error_r[0] || u_props.g_wr[w].abort_r[0] ||
                    u_props.g_wr[w].addressed_r[0] == u_props.g_wr[w].beats_r[0]);
          end
        end
      end
    end

    always_comb begin
      if (rst_n_r) begin
        assert (32'(u_dma.u_w_order.count_r) <= W_ORDER_DEPTH);
        assert (u_dma.u_w_order.write_index_r == 3'(32'(u_dma.u_w_order.read_index_r) +
                32'(u_dma.u_w_order.count_r)));
        for (int unsigned k = 0; k < W_ORDER_DEPTH; k++) begin
          assert (k >= 32'(u_dma.u_w_order.count_r) ||
                  (32'(u_dma.u_w_order.entry_r[3'(32'(u_dma.u_w_order.read_index_r) + k)][
                  BURST_W+:STREAM_INDEX_W]) < WR_STREAMS &&
                  32'(u_dma.u_w_order.entry_r[3'(32'(u_dma.u_w_order.read_index_r) + k)][
                  BURST_W-1:0]) >= 1 &&
                  32'(u_dma.u_w_order.entry_r[3'(32'(u_dma.u_w_order.read_index_r) + k)][
                  BURST_W-1:0]) <= BURST_BEATS_MAX));
        end
        assert (u_dma.u_w_order.count_r == '0 ? u_dma.w_count_r == '0 :
                u_dma.w_count_r < u_dma.w_beats);
        assert (!o_axi_awvalid || 32'(o_axi_awlen) < BURST_BEATS_MAX);
        assert (!o_axi_awvalid || (o_axi_awid == WR_STREAM_ID[0]) ||
                (o_axi_awid == WR_STREAM_ID[1]) || (o_axi_awid == WR_STREAM_ID[2]));
        assert (!u_dma.b_valid_r || (u_dma.b_id_r == WR_STREAM_ID[0]) ||
                (u_dma.b_id_r == WR_STREAM_ID[1]) || (u_dma.b_id_r == WR_STREAM_ID[2]));
        assert (!u_dma.r_valid_r || (u_dma.r_id_r == RD_STREAM_ID[0]) ||
                (u_dma.r_id_r == RD_STREAM_ID[1]) || (u_dma.r_id_r == RD_STREAM_ID[2]));
      end
    end
  end

  // REACHABILITY
  if (COVERS) begin : g_covers
    always_comb begin
      if (rst_n_r) begin
        cover (32'(u_props.reads_r) + 32'(o_axi_arvalid) == READS_OUTSTANDING &&
               u_dma.rd_req_valid != '0);
        cover (o_rd_done[0] && o_rd_err[0]);
        cover (o_wr_done[0] && o_wr_err[0]);
        cover (o_rd_done[2] && !u_props.g_rd[2].error_r[0] && !u_props.g_rd[2].abort_r[0] &&
               u_props.g_rd[2].beats_r[0] > 1);
        cover (o_wr_done[2] && !u_props.g_wr[2].error_r[0] && !u_props.g_wr[2].abort_r[0] &&
               u_props.g_wr[2].beats_r[0] > 1);
        // The LLR stream alone with eight reads open, and a second command taken while the
        // first is held, on a read and a write stream, the first ending with an error
        cover (32'(g_rd_bursts[0].count_r) + 32'(o_axi_arvalid &&
               o_axi_arid == RD_STREAM_ID[0]) == READS_OUTSTANDING);
        cover (u_props.g_rd[1].accept && u_props.g_rd[1].remaining);
        cover (u_props.g_wr[0].accept && u_props.g_wr[0].remaining);
        cover (o_rd_done[1] && o_rd_err[1] && u_props.g_rd[1].held_r == 2'd2);
        cover (o_wr_done[0] && o_wr_err[0] && u_props.g_wr[0].held_r == 2'd2);
      end
    end
  end

  // The younger command after an error response ended the older one, as seen at the done
  if (QUEUE_COVERS) begin : g_queue_covers
    logic rd_after_error_r;
    logic wr_after_error_r;
    logic rd_error_done;
    logic wr_error_done;

    assign rd_error_done = o_rd_done[0] && o_rd_err[0] && (u_props.g_rd[0].held_r == 2'd2);
    assign wr_error_done = o_wr_done[0] && o_wr_err[0] && (u_props.g_wr[0].held_r == 2'd2);

    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        rd_after_error_r <= 1'b0;
        wr_after_error_r <= 1'b0;
      end else begin
        if (o_rd_done[0]) begin
          rd_after_error_r <= rd_error_done;
        end
        if (o_wr_done[0]) begin
          wr_after_error_r <= wr_error_done;
        end
      end
    end

    always_comb begin
      if (rst_n_r) begin
        if (CHECK_READS[0]) begin
          cover (o_rd_valid[0] && i_rd_ready[0] && o_rd_last[0] &&
                 (rd_after_error_r || rd_error_done));
          cover (i_rd_abort[0] && (u_dma.g_rd_stream[0].u_rd_stream.held_r == 2'd2));
        end
        if (CHECK_WRITES[0]) begin
          cover (o_wr_done[0] && !o_wr_err[0] && !u_props.g_wr[0].abort_r[0] && wr_after_error_r);
          cover (i_wr_abort[0] && (u_dma.g_wr_stream[0].u_wr_stream.held_r == 2'd2));
        end
      end
    end
  end

  // CHECKER
  stn_dma_props #(
      .CHECK_READS (CHECK_READS),
      .CHECK_WRITES(CHECK_WRITES),
      .CHECK_DATA  (CHECK_DATA),
      .DATA_BITS   (DATA_BITS)
  ) u_props (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n_r),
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
      .rd_grant      (u_dma.rd_grant),
      .i_wr_cmd_valid(i_wr_cmd_valid),
      .o_wr_cmd_ready(o_wr_cmd_ready),
      .i_wr_cmd_addr (i_wr_cmd_addr),
      .i_wr_cmd_bytes(i_wr_cmd_bytes),
      .i_wr_valid    (i_wr_valid),
      .o_wr_ready    (o_wr_ready),
      .o_wr_done     (o_wr_done),
      .o_wr_err      (o_wr_err),
      .i_wr_abort    (i_wr_abort),
      .wr_grant      (u_dma.wr_grant),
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

endmodule
