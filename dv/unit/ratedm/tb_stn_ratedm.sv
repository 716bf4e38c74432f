// Unit testbench of stn_ratedm against the rate-recovery reference model.
module tb_stn_ratedm;

  import stn_pkg::*;
  import stn_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned BUDGET_CYCLES = 3200;
  localparam int unsigned HARQ_BUDGET_CYCLES = 4800;
  localparam int unsigned LLR_BASE = 32'h0001_0000;
  localparam int unsigned SB_BASE = 32'h0100_0000;
  localparam int unsigned SB_IN_BASE = 32'h0200_0000;
  localparam int unsigned GUARD = 16;  // bytes checked untouched around the soft buffer
  localparam byte GUARD_VALUE = 8'h5A;
  localparam int STANDARD_PERM[32] = '{
      0, 16, 8, 24, 4, 20, 12, 28, 2, 18, 10, 26, 6, 22, 14, 30,
      1, 17, 9, 25, 5, 21, 13, 29, 3, 19, 11, 27, 7, 23, 15, 31};

  // STREAM BEHAVIOUR OF ONE JOB
  typedef struct {
    int ready_pct;        // chance of READY (commands, write data) in a cycle
    int valid_pct;        // chance of a read beat being offered in a cycle
    int read_latency;     // cycles from read command to first beat
    int write_latency;    // cycles from the last write beat to done
    int read_err_beat;    // beat that returns an error, -1 for none
    int read_err_delay;   // cycles from that beat to done, -1 for random
    int write_err_cmd;    // write command of the job that gets an error response, -1 for none
    int write_err_beat;   // beat of that command after which the error is seen
    int stored_err_cmd;   // soft-buffer read command of the job that fails, -1 for none
    int stored_err_beat;  // beat of that command that returns the error
  } stream_cfg_t;

  typedef struct {
    string name;
    int k;
    int f;
    int e;
    int ncb;
    int rv;
    int perm[32];
    bit sb_write;
    bit harq;
    bit loud;             // channel bytes of large magnitude, so sums saturate often
    int unsigned llr_addr;
    int unsigned sb_addr;
    int unsigned sb_in_addr;
    stream_cfg_t streams;
  } job_cfg_t;

  logic clk;
  logic rst_n;

  // DUT PORTS
  logic start;
  desc_t desc;
  logic [SUBBLOCK_COLS-1:0][PERM_W-1:0] perm;
  logic busy;
  logic done;
  status_e status;
  logic sb_write_issued;
  logic first_fetch;  // the LLR read command is accepted
  logic llr_cmd_valid;
  logic llr_cmd_ready;
  logic [AXI_ADDR_W-1:0] llr_cmd_addr;
  logic [DMA_BYTES_W-1:0] llr_cmd_bytes;
  logic llr_valid;
  logic llr_ready;
  logic [AXI_DATA_W-1:0] llr_data;
  logic llr_last;
  logic llr_done;
  logic llr_err;
  logic llr_abort;
  logic sbr_cmd_valid;
  logic sbr_cmd_ready;
  logic [AXI_ADDR_W-1:0] sbr_cmd_addr;
  logic [DMA_BYTES_W-1:0] sbr_cmd_bytes;
  logic sbr_valid;
  logic sbr_ready;
  logic [AXI_DATA_W-1:0] sbr_data;
  logic sbr_last;
  logic sbr_done;
  logic sbr_err;
  logic sbr_abort;
  logic sb_cmd_valid;
  logic sb_cmd_ready;
  logic [AXI_ADDR_W-1:0] sb_cmd_addr;
  logic [DMA_BYTES_W-1:0] sb_cmd_bytes;
  logic sb_valid;
  logic sb_ready;
  logic [AXI_DATA_W-1:0] sb_data;
  logic sb_done;
  logic sb_err;
  logic sb_abort;
  logic [LANES-1:0] ld1_valid;
  llr_field_e [LANES-1:0] ld1_field;
  logic [LANES-1:0][ROW_W-1:0] ld1_row;
  logic [LANES-1:0][CH_W-1:0] ld1_value;
  logic [LANES-1:0] ld2_valid;
  logic [LANES-1:0][ROW_W-1:0] ld2_row;
  logic [LANES-1:0][CH_W-1:0] ld2_value;
  logic tail_valid;
  logic [3:0] tail_index;
  logic [CH_W-1:0] tail_value;

  stn_ratedm u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_desc           (desc),
      .i_perm           (perm),
      .o_busy           (busy),
      .o_done           (done),
      .o_status         (status),
      .o_sb_write_issued(sb_write_issued),
      .o_llr_cmd_valid  (llr_cmd_valid),
      .i_llr_cmd_ready  (llr_cmd_ready),
      .o_llr_cmd_addr   (llr_cmd_addr),
      .o_llr_cmd_bytes  (llr_cmd_bytes),
      .i_llr_valid      (llr_valid),
      .o_llr_ready      (llr_ready),
      .i_llr_data       (llr_data),
      .i_llr_last       (llr_last),
      .i_llr_done       (llr_done),
      .i_llr_err        (llr_err),
      .o_llr_abort      (llr_abort),
      .o_sb_rd_cmd_valid(sbr_cmd_valid),
      .i_sb_rd_cmd_ready(sbr_cmd_ready),
      .o_sb_rd_cmd_addr (sbr_cmd_addr),
      .o_sb_rd_cmd_bytes(sbr_cmd_bytes),
      .i_sb_rd_valid    (sbr_valid),
      .o_sb_rd_ready    (sbr_ready),
      .i_sb_rd_data     (sbr_data),
      .i_sb_rd_done     (sbr_done),
      .i_sb_rd_err      (sbr_err),
      .o_sb_rd_abort    (sbr_abort),
      .o_sb_cmd_valid   (sb_cmd_valid),
      .i_sb_cmd_ready   (sb_cmd_ready),
      .o_sb_cmd_addr    (sb_cmd_addr),
      .o_sb_cmd_bytes   (sb_cmd_bytes),
      .o_sb_valid       (sb_valid),
      .i_sb_ready       (sb_ready),
      .o_sb_data        (sb_data),
      .i_sb_done        (sb_done),
      .i_sb_err         (sb_err),
      .o_sb_abort       (sb_abort),
      .o_ld1_valid      (ld1_valid),
      .o_ld1_field      (ld1_field),
      .o_ld1_row        (ld1_row),
      .o_ld1_value      (ld1_value),
      .o_ld2_valid      (ld2_valid),
      .o_ld2_row        (ld2_row),
      .o_ld2_value      (ld2_value),
      .o_tail_valid     (tail_valid),
      .o_tail_index     (tail_index),
      .o_tail_value     (tail_value)
  );

  assign first_fetch = llr_cmd_valid && llr_cmd_ready;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // MEMORY
  byte mem[int unsigned];

  function automatic byte mem_read(int unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  stream_cfg_t cfg;
  int unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // STREAM MONITORS
  int sb_commands_done;
  int sb_commands;
  int llr_commands;
  int llr_aborts;
  int sb_aborts;
  int sbr_aborts;
  int sbr_commands;
  int sbr_commands_done;
  int unsigned sbr_cmd_addrs[$];
  int sbr_writes_done_at_cmd[$];  // finished write commands when each read command was taken

  always @(posedge clk) begin
    if (rst_n) begin
      if (llr_abort) llr_aborts++;
      if (sb_abort) sb_aborts++;
      if (sbr_abort) sbr_aborts++;
      if (sb_done && !sb_err) sb_commands_done++;
      if (sbr_done && !sbr_err) sbr_commands_done++;
      if (sb_cmd_valid && sb_cmd_ready) sb_commands++;
      if (llr_cmd_valid && llr_cmd_ready) llr_commands++;
      if (sbr_cmd_valid && sbr_cmd_ready) begin
        sbr_commands++;
        sbr_cmd_addrs.push_back(sbr_cmd_addr);
        sbr_writes_done_at_cmd.push_back(sb_commands_done);
      end
    end
  end

`ifndef RATEDM_DMA
  // LLR READ STREAM MODEL
  typedef enum {RD_IDLE, RD_RUN, RD_FAIL} rd_state_e;
  rd_state_e rd_state;
  int unsigned rd_word;  // address of the next beat's memory word
  int rd_beat;
  int rd_beats;
  int rd_wait;
  int rd_commands;
  int rd_aborts;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_state <= RD_IDLE;
      llr_cmd_ready <= 1'b0;
      llr_valid <= 1'b0;
      llr_last <= 1'b0;
      llr_done <= 1'b0;
      llr_err <= 1'b0;
    end else begin
      llr_done <= 1'b0;
      llr_err <= 1'b0;
      case (rd_state)
        RD_IDLE: begin
          llr_valid <= 1'b0;
          if (llr_cmd_valid && llr_cmd_ready) begin
            llr_cmd_ready <= 1'b0;
            rd_word = llr_cmd_addr & ~32'd7;
            rd_beats = ((llr_cmd_addr % 8) + llr_cmd_bytes + 7) / 8;
            rd_beat = 0;
            rd_wait = cfg.read_latency;
            rd_commands++;
            rd_state <= RD_RUN;
          end else begin
            llr_cmd_ready <= chance(cfg.ready_pct);
          end
        end
        RD_RUN: begin
          if (llr_abort) begin
            rd_aborts++;
            llr_valid <= 1'b0;
            rd_wait = 2 + $urandom_range(6);
            rd_state <= RD_FAIL;
          end else begin
            if (llr_valid && llr_ready) begin
              rd_beat++;
              rd_word += 8;
            end
            if (rd_beat == rd_beats) begin
              llr_valid <= 1'b0;
              llr_done <= 1'b1;
              rd_state <= RD_IDLE;
            end else if (rd_beat == cfg.read_err_beat) begin
              // The DMA drops the failing beat and everything after it
              llr_valid <= 1'b0;
              rd_wait = (cfg.read_err_delay >= 0) ? cfg.read_err_delay : 1 + $urandom_range(8);
              rd_state <= RD_FAIL;
            end else if (!(llr_valid && !llr_ready)) begin
              if (rd_wait > 0) begin
                rd_wait--;
                llr_valid <= 1'b0;
              end else if (chance(cfg.valid_pct)) begin
                llr_valid <= 1'b1;
                for (int i = 0; i < 8; i++) llr_data[8*i+:8] <= mem_read(rd_word + i);
                llr_last <= rd_beat == rd_beats - 1;
              end else begin
                llr_valid <= 1'b0;
              end
            end
          end
        end
        RD_FAIL: begin
          if (rd_wait > 0) begin
            rd_wait--;
          end else begin
            llr_done <= 1'b1;
            llr_err <= rd_aborts == 0;
            rd_state <= RD_IDLE;
          end
        end
        default: rd_state <= RD_IDLE;
      endcase
    end
  end

  // SOFT-BUFFER READ STREAM MODEL
  rd_state_e srd_state;
  int unsigned srd_word;
  int srd_beat;
  int srd_beats;
  int srd_wait;
  int srd_command;  // commands accepted in this job, counted from 0
  int srd_aborts;

  always @(posedge clk) begin
    if (!rst_n) begin
      srd_state <= RD_IDLE;
      sbr_cmd_ready <= 1'b0;
      sbr_valid <= 1'b0;
      sbr_last <= 1'b0;
      sbr_done <= 1'b0;
      sbr_err <= 1'b0;
    end else begin
      sbr_done <= 1'b0;
      sbr_err <= 1'b0;
      case (srd_state)
        RD_IDLE: begin
          sbr_valid <= 1'b0;
          if (sbr_cmd_valid && sbr_cmd_ready) begin
            sbr_cmd_ready <= 1'b0;
            srd_word = sbr_cmd_addr & ~32'd7;
            srd_beats = ((sbr_cmd_addr % 8) + sbr_cmd_bytes + 7) / 8;
            srd_beat = 0;
            srd_wait = cfg.read_latency;
            srd_state <= RD_RUN;
          end else begin
            sbr_cmd_ready <= chance(cfg.ready_pct);
          end
        end
        RD_RUN: begin
          if (sbr_abort) begin
            srd_aborts++;
            sbr_valid <= 1'b0;
            srd_wait = 2 + $urandom_range(6);
            srd_state <= RD_FAIL;
          end else begin
            if (sbr_valid && sbr_ready) begin
              srd_beat++;
              srd_word += 8;
            end
            if (srd_beat == srd_beats) begin
              sbr_valid <= 1'b0;
              sbr_done <= 1'b1;
              srd_command++;
              srd_state <= RD_IDLE;
            end else if (srd_command == cfg.stored_err_cmd && srd_beat == cfg.stored_err_beat) begin
              sbr_valid <= 1'b0;
              srd_wait = 1 + $urandom_range(8);
              srd_state <= RD_FAIL;
            end else if (!(sbr_valid && !sbr_ready)) begin
              if (srd_wait > 0) begin
                srd_wait--;
                sbr_valid <= 1'b0;
              end else if (chance(cfg.valid_pct)) begin
                sbr_valid <= 1'b1;
                for (int i = 0; i < 8; i++) sbr_data[8*i+:8] <= mem_read(srd_word + i);
                sbr_last <= srd_beat == srd_beats - 1;
              end else begin
                sbr_valid <= 1'b0;
              end
            end
          end
        end
        RD_FAIL: begin
          if (srd_wait > 0) begin
            srd_wait--;
          end else begin
            sbr_done <= 1'b1;
            sbr_err <= srd_aborts == 0;
            srd_command++;
            srd_state <= RD_IDLE;
          end
        end
        default: srd_state <= RD_IDLE;
      endcase
    end
  end

  // SOFT-BUFFER WRITE STREAM MODEL
  typedef enum {WR_IDLE, WR_RUN, WR_RESP, WR_DRAIN} wr_state_e;
  wr_state_e wr_state;
  int unsigned wr_addr;
  int unsigned wr_end;
  int unsigned wr_word;
  int wr_beat;
  int wr_beats;
  int wr_wait;
  int wr_command;  // commands accepted in this job
  bit wr_failed;
  int wr_aborts;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_state <= WR_IDLE;
      sb_cmd_ready <= 1'b0;
      sb_ready <= 1'b0;
      sb_done <= 1'b0;
      sb_err <= 1'b0;
    end else begin
      sb_done <= 1'b0;
      sb_err <= 1'b0;
      case (wr_state)
        WR_IDLE: begin
          sb_ready <= 1'b0;
          if (sb_cmd_valid && sb_cmd_ready) begin
            sb_cmd_ready <= 1'b0;
            wr_addr = sb_cmd_addr;
            wr_end = sb_cmd_addr + sb_cmd_bytes;
            wr_word = sb_cmd_addr & ~32'd7;
            wr_beats = ((sb_cmd_addr % 8) + sb_cmd_bytes + 7) / 8;
            wr_beat = 0;
            wr_failed = 1'b0;
            wr_state <= WR_RUN;
            sb_ready <= chance(cfg.ready_pct);
          end else begin
            sb_cmd_ready <= chance(cfg.ready_pct);
          end
        end
        WR_RUN, WR_DRAIN: begin
          if (sb_valid && sb_ready) begin
            if (wr_state == WR_RUN) begin
              for (int i = 0; i < 8; i++) begin
                if (wr_word + i >= wr_addr && wr_word + i < wr_end) mem[wr_word + i] = sb_data[8*i+:8];
              end
            end
            wr_beat++;
            wr_word += 8;
          end
          if (wr_state == WR_RUN && sb_abort) begin
            wr_aborts++;
            wr_state <= WR_DRAIN;
            wr_wait = 2 + $urandom_range(6);
            sb_ready <= 1'b1;
          end else if (wr_state == WR_RUN && wr_command == cfg.write_err_cmd &&
                       wr_beat == cfg.write_err_beat + 1) begin
            wr_failed = 1'b1;
            wr_state <= WR_DRAIN;
            wr_wait = 1 + $urandom_range(8);
            sb_ready <= 1'b1;
          end else if (wr_state == WR_RUN && wr_beat == wr_beats) begin
            sb_ready <= 1'b0;
            wr_wait = cfg.write_latency;
            wr_state <= WR_RESP;
          end else if (wr_state == WR_DRAIN) begin
            // Outstanding responses return while the rest of the data is dropped
            if (wr_wait > 0) begin
              wr_wait--;
              sb_ready <= wr_beat < wr_beats;
            end else begin
              sb_ready <= 1'b0;
              sb_done <= 1'b1;
              sb_err <= wr_failed;
              wr_command++;
              wr_state <= WR_IDLE;
            end
          end else begin
            sb_ready <= chance(cfg.ready_pct);
          end
        end
        WR_RESP: begin
          if (wr_wait > 0) begin
            wr_wait--;
          end else begin
            sb_done <= 1'b1;
            wr_command++;
            wr_state <= WR_IDLE;
          end
        end
        default: wr_state <= WR_IDLE;
      endcase
    end
  end

  // Whether the other stream had to be aborted when an error was reported
  int rd_left_at_error;
  bit wr_live_at_error;

  bit stored_live_at_error;

  always @(posedge clk) begin
    if (rst_n && sb_done && sb_err) rd_left_at_error = (rd_state == RD_RUN) ? rd_beats - rd_beat : 0;
    if (rst_n && llr_done && llr_err) wr_live_at_error = (wr_state == WR_RUN) || sb_cmd_valid;
    if (rst_n && sbr_done && sbr_err) begin
      rd_left_at_error = (rd_state == RD_RUN) ? rd_beats - rd_beat : 0;
      wr_live_at_error = (wr_state == WR_RUN) || sb_cmd_valid;
    end
    if (rst_n && ((llr_done && llr_err) || (sb_done && sb_err))) stored_live_at_error = (srd_state == RD_RUN) && (srd_beats - srd_beat > 8);
  end

  function automatic bit streams_idle();
    return rd_state == RD_IDLE && wr_state == WR_IDLE && srd_state == RD_IDLE;
  endfunction

`else
  // DMA WITH AN AXI4 MEMORY OF ONE-CYCLE LATENCY AND NO BACK-PRESSURE
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [AXI_LEN_W-1:0] axi_awlen;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic axi_rlast;

  logic [RD_STREAMS-1:0] rd_cmd_ready;
  logic [RD_STREAMS-1:0] rd_valid;
  logic [RD_STREAMS-1:0][AXI_DATA_W-1:0] rd_data;
  logic [RD_STREAMS-1:0] rd_last;
  logic [RD_STREAMS-1:0] rd_done;
  logic [RD_STREAMS-1:0] rd_err;
  logic [WR_STREAMS-1:0] wr_cmd_ready;
  logic [WR_STREAMS-1:0] wr_ready;
  logic [WR_STREAMS-1:0] wr_done;
  logic [WR_STREAMS-1:0] wr_err;

  stn_dma u_dma (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rd_cmd_valid({1'b0, sbr_cmd_valid, llr_cmd_valid}),
      .o_rd_cmd_ready(rd_cmd_ready),
      .i_rd_cmd_addr ({32'd0, sbr_cmd_addr, llr_cmd_addr}),
      .i_rd_cmd_bytes({16'd0, sbr_cmd_bytes, llr_cmd_bytes}),
      .o_rd_valid    (rd_valid),
      .i_rd_ready    ({1'b0, sbr_ready, llr_ready}),
      .o_rd_data     (rd_data),
      .o_rd_last     (rd_last),
      .o_rd_done     (rd_done),
      .o_rd_err      (rd_err),
      .i_rd_abort    ({1'b0, sbr_abort, llr_abort}),
      .i_wr_cmd_valid({2'b00, sb_cmd_valid}),
      .o_wr_cmd_ready(wr_cmd_ready),
      .i_wr_cmd_addr ({64'd0, sb_cmd_addr}),
      .i_wr_cmd_bytes({32'd0, sb_cmd_bytes}),
      .i_wr_valid    ({2'b00, sb_valid}),
      .o_wr_ready    (wr_ready),
      .i_wr_data     ({128'd0, sb_data}),
      .o_wr_done     (wr_done),
      .o_wr_err      (wr_err),
      .i_wr_abort    ({2'b00, sb_abort}),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (axi_awready),
      .o_axi_awid    (axi_awid),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (),
      .o_axi_awburst (),
      .o_axi_awcache (),
      .o_axi_awprot  (),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (axi_wready),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .i_axi_bvalid  (axi_bvalid),
      .o_axi_bready  (axi_bready),
      .i_axi_bid     (axi_bid),
      .i_axi_bresp   (2'b00),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (axi_arready),
      .o_axi_arid    (axi_arid),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (),
      .o_axi_arburst (),
      .o_axi_arcache (),
      .o_axi_arprot  (),
      .i_axi_rvalid  (axi_rvalid),
      .o_axi_rready  (axi_rready),
      .i_axi_rid     (axi_rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (2'b00),
      .i_axi_rlast   (axi_rlast)
  );

  assign llr_cmd_ready = rd_cmd_ready[0];
  assign llr_valid = rd_valid[0];
  assign llr_data = rd_data[0];
  assign llr_last = rd_last[0];
  assign llr_done = rd_done[0];
  assign llr_err = rd_err[0];
  assign sbr_cmd_ready = rd_cmd_ready[1];
  assign sbr_valid = rd_valid[1];
  assign sbr_data = rd_data[1];
  assign sbr_last = rd_last[1];
  assign sbr_done = rd_done[1];
  assign sbr_err = rd_err[1];
  assign sb_cmd_ready = wr_cmd_ready[0];
  assign sb_ready = wr_ready[0];
  assign sb_done = wr_done[0];
  assign sb_err = wr_err[0];
  assign axi_awready = rst_n;
  assign axi_wready = rst_n;
  assign axi_arready = rst_n;

  typedef struct {
    int unsigned addr;
    int beats;
    logic [AXI_ID_W-1:0] id;
  } burst_t;

  burst_t read_bursts[$];
  burst_t write_bursts[$];
  logic [AXI_ID_W-1:0] responses[$];
  int read_beat;
  int write_beat;
  int rd_left_at_error;
  bit wr_live_at_error;
  bit stored_live_at_error;

  // Data of an accepted address appears in the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      read_bursts.delete();
      write_bursts.delete();
      responses.delete();
      read_beat = 0;
      write_beat = 0;
      axi_rvalid <= 1'b0;
      axi_bvalid <= 1'b0;
    end else begin
      if (axi_arvalid && axi_arready) read_bursts.push_back('{axi_araddr, int'(axi_arlen) + 1, axi_arid});
      if (axi_awvalid && axi_awready) write_bursts.push_back('{axi_awaddr, int'(axi_awlen) + 1, axi_awid});
      if (axi_rvalid && axi_rready) begin
        read_beat++;
        if (read_beat == read_bursts[0].beats) begin
          void'(read_bursts.pop_front());
          read_beat = 0;
        end
      end
      if (read_bursts.size() != 0) begin
        axi_rvalid <= 1'b1;
        axi_rid <= read_bursts[0].id;
        axi_rlast <= read_beat == read_bursts[0].beats - 1;
        for (int i = 0; i < 8; i++) axi_rdata[8*i+:8] <= mem_read(read_bursts[0].addr + 8 * read_beat + i);
      end else begin
        axi_rvalid <= 1'b0;
      end
      if (axi_wvalid && axi_wready) begin
        if (write_bursts.size() == 0) $fatal(1, "W beat before its address");
        for (int i = 0; i < 8; i++) begin
          if (axi_wstrb[i]) mem[write_bursts[0].addr + 8 * write_beat + i] = axi_wdata[8*i+:8];
        end
        write_beat++;
        if (axi_wlast) begin
          responses.push_back(write_bursts[0].id);
          void'(write_bursts.pop_front());
          write_beat = 0;
        end
      end
      if (axi_bvalid && axi_bready) void'(responses.pop_front());
      if (responses.size() != 0 && !(axi_bvalid && !axi_bready)) begin
        axi_bvalid <= 1'b1;
        axi_bid <= responses[0];
      end else if (!(axi_bvalid && !axi_bready)) begin
        axi_bvalid <= 1'b0;
      end
    end
  end

  function automatic bit streams_idle();
    return read_bursts.size() == 0 && write_bursts.size() == 0 && responses.size() == 0;
  endfunction
`endif

  // LOAD CAPTURE
  int cap[3][LANES][SEG_MAX];
  int cap_count[3][LANES][SEG_MAX];
  int cap_tail[TAIL_VALUES];
  int cap_tail_count[TAIL_VALUES];
  int first_fetches;
  int unsigned fetch_at;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < LANES; b++) begin
        if (ld1_valid[b]) begin
          int s;
          s = (ld1_field[b] == LLR_FIELD_SYS) ? 0 : (ld1_field[b] == LLR_FIELD_PAR1) ? 1 : -1;
          if (s < 0) begin
            $display("CASE ld1 bank %0d carries field %s", b, ld1_field[b].name());
            cap_count[0][b][0] += 1000;
          end else begin
            cap[s][b][ld1_row[b]] = $signed(ld1_value[b]);
            cap_count[s][b][ld1_row[b]]++;
          end
        end
        if (ld2_valid[b]) begin
          cap[2][b][ld2_row[b]] = $signed(ld2_value[b]);
          cap_count[2][b][ld2_row[b]]++;
        end
      end
      if (tail_valid) begin
        if (tail_index < TAIL_VALUES) begin
          cap_tail[tail_index] = $signed(tail_value);
          cap_tail_count[tail_index]++;
        end else begin
          cap_tail_count[0] += 1000;
        end
      end
      if (first_fetch) begin
        first_fetches++;
        fetch_at = cycle;
      end
    end
  end

  // COLUMN-BUFFER READS
  // Only the banks still draining are read, so every RAM read leaves as one load-port value
  int cb_reads;
  int ld_values;

  always @(posedge clk) begin
    if (rst_n) begin
      cb_reads += $countones(u_dut.u_colbuf.rd);
      ld_values += $countones(ld1_valid) + $countones(ld2_valid);
    end
  end

  // PORT RULES DURING RESET
  int reset_violations;

  always @(posedge clk) begin
    if (!rst_n && (llr_cmd_valid || llr_ready || sb_cmd_valid || sb_valid || sbr_cmd_valid || sbr_ready ||
                   sbr_abort || (ld1_valid != '0) ||
                   (ld2_valid != '0) || tail_valid || done)) begin
      reset_violations++;
    end
  end

  // TEST BOOKKEEPING
  int passed;
  int failed;
  int unsigned seed;
  int measured_cycles;
  int load_cycles;  // first LLR read request to done
  string only;

  function automatic void report(string name, string problem);
    if (problem == "") begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %s", name, problem);
    end
  endfunction

  function automatic stream_cfg_t fast_streams();
    stream_cfg_t s;
    s.ready_pct = 100;
    s.valid_pct = 100;
    s.read_latency = 4;
    s.write_latency = 20;
    s.read_err_beat = -1;
    s.read_err_delay = -1;
    s.write_err_cmd = -1;
    s.write_err_beat = -1;
    s.stored_err_cmd = -1;
    s.stored_err_beat = -1;
    return s;
  endfunction

  function automatic stream_cfg_t random_streams();
    stream_cfg_t s;
    s = fast_streams();
    s.ready_pct = 30 + $urandom_range(70);
    s.valid_pct = 30 + $urandom_range(70);
    s.read_latency = 1 + $urandom_range(12);
    s.write_latency = 1 + $urandom_range(30);
    return s;
  endfunction

  function automatic int rows_of(int k);
    return (k + 4 + 31) / 32;
  endfunction

  function automatic int max_e(int k, int f, int ncb);
    return ncb - 3 * (32 * rows_of(k) - k - 4) - 2 * f;
  endfunction

  function automatic job_cfg_t make_job(string name, int k, int f, int ncb, int e, int rv);
    job_cfg_t j;
    j.name = name;
    j.k = k;
    j.f = f;
    j.ncb = ncb;
    j.e = e;
    j.rv = rv;
    j.perm = STANDARD_PERM;
    j.sb_write = 1'b1;
    j.harq = 1'b0;
    j.loud = 1'b0;
    j.llr_addr = LLR_BASE + 8 * $urandom_range(64);
    j.sb_addr = SB_BASE + 8 * $urandom_range(64);
    j.sb_in_addr = SB_IN_BASE + 8 * $urandom_range(64);
    j.streams = random_streams();
    return j;
  endfunction

  function automatic void shuffle_perm(ref int p[32]);
    for (int i = 31; i > 0; i--) begin
      int j;
      int t;
      j = $urandom_range(i);
      t = p[i];
      p[i] = p[j];
      p[j] = t;
    end
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    start <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
  endtask

  task automatic clear_capture();
    foreach (cap_count[s, b, r]) cap_count[s][b][r] = 0;
    foreach (cap_tail_count[i]) cap_tail_count[i] = 0;
    first_fetches = 0;
    cb_reads = 0;
    ld_values = 0;
    sb_commands_done = 0;
    sb_commands = 0;
    llr_commands = 0;
    llr_aborts = 0;
    sb_aborts = 0;
    sbr_aborts = 0;
    sbr_commands = 0;
    sbr_commands_done = 0;
    sbr_cmd_addrs.delete();
    sbr_writes_done_at_cmd.delete();
    rd_left_at_error = 0;
    wr_live_at_error = 1'b0;
    stored_live_at_error = 1'b0;
`ifndef RATEDM_DMA
    rd_commands = 0;
    rd_aborts = 0;
    srd_command = 0;
    srd_aborts = 0;
    wr_command = 0;
    wr_aborts = 0;
`endif
  endtask

  function automatic byte loud_byte();
    int v;
    v = chance(3) ? (chance(50) ? -128 : 127) : 20 + $urandom_range(20);
    return byte'(chance(50) ? -v : v);
  endfunction

  // Places the job in memory and pulses start. A HARQ job finds sb_old at SB_IN, and a job
  // that shares one buffer for SB_IN and SB_OUT finds it there as well.
  task automatic launch(input job_cfg_t j, input byte sb_old[], output byte llr[]);
    llr = new[j.e];
    foreach (llr[i]) begin
      llr[i] = j.loud ? loud_byte() : byte'($urandom_range(255));
      mem[j.llr_addr + i] = llr[i];
    end
    for (int q = -int'(GUARD); q < j.ncb + int'(GUARD); q++) mem[j.sb_addr + q] = GUARD_VALUE;
    if (j.harq) begin
      for (int q = -int'(GUARD); q < j.ncb + int'(GUARD); q++) begin
        mem[j.sb_in_addr + q] = (q < 0 || q >= j.ncb) ? GUARD_VALUE : sb_old[q];
      end
    end
    cfg = j.streams;
    clear_capture();
    desc = '0;
    desc.k = K_W'(j.k);
    desc.f = K_W'(j.f);
    desc.e = CB_W'(j.e);
    desc.ncb = CB_W'(j.ncb);
    desc.rv = 2'(j.rv);
    desc.sb_write = j.sb_write;
    desc.harq = j.harq;
    desc.llr_addr = j.llr_addr;
    desc.sb_out_addr = j.sb_addr;
    desc.sb_in_addr = j.harq ? j.sb_in_addr : 32'hDEAD_0000;
    desc.out_addr = 32'hBEEF_0000;
    for (int c = 0; c < 32; c++) perm[c] = PERM_W'(j.perm[c]);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic wait_done(output int cycles, output bit timed_out);
    int n;
    n = 0;
    timed_out = 1'b0;
    while (!done) begin
      @(posedge clk);
      n++;
      if (n > WATCHDOG_CYCLES) begin
        timed_out = 1'b1;
        break;
      end
    end
    cycles = n;
  endtask

  // Expected values written from the decoder note, section "Rate recovery": the walk repeats
  // until every byte is taken, and each walk adds to what the walk before left, saturating.
  // Returns the number of walks.
  function automatic int expect_walks(job_cfg_t j, input byte llr[], input byte sb_old[], output int d0[],
                                      output int d1[], output int d2[], output byte sb_new[]);
    int stream[];
    int index[];
    int values[];
    int nonnull;
    int walks;
    int start;
    int taken;
    stn_rm_model::cb_map(j.k, j.f, j.perm, stream, index);
    nonnull = 0;
    for (int q = 0; q < j.ncb; q++) nonnull += (stream[q] >= 0);
    walks = (j.e + nonnull - 1) / nonnull;
    values = new[j.ncb];
    for (int q = 0; q < j.ncb; q++) begin
      values[q] = (j.harq && stream[q] >= 0) ? stn_rm_model::sat(int'(sb_old[q]), CH_MAX) : 0;
    end
    start = stn_rm_model::k0(j.k, j.ncb, j.rv);
    taken = 0;
    for (int w = 0; w < walks; w++) begin
      for (int i = 0; i < j.ncb; i++) begin
        int q;
        int x;
        q = (start + i) % j.ncb;
        if (stream[q] < 0) continue;
        x = 0;
        if (taken < j.e) begin
          x = stn_rm_model::sat(int'(llr[taken]), CH_MAX);
          taken++;
        end
        values[q] = stn_rm_model::sat(values[q] + x, CH_MAX);
      end
    end
    sb_new = new[j.ncb];
    d0 = new[j.k + 4];
    d1 = new[j.k + 4];
    d2 = new[j.k + 4];
    for (int q = 0; q < j.ncb; q++) begin
      sb_new[q] = byte'(values[q]);
      case (stream[q])
        0: d0[index[q]] = values[q];
        1: d1[index[q]] = values[q];
        2: d2[index[q]] = values[q];
        default: ;
      endcase
    end
    for (int n = 0; n < j.f; n++) begin
      d0[n] = CH_MAX;
      d1[n] = 0;
    end
    return walks;
  endfunction

  function automatic string check_load(job_cfg_t j, int walks, input int d0[], input int d1[], input int d2[]);
    int w;
    int d[3][];
    w = j.k / 4;
    d[0] = d0;
    d[1] = d1;
    d[2] = d2;
    for (int s = 0; s < 3; s++) begin
      for (int n = 0; n < j.k; n++) begin
        int b;
        int r;
        b = n / w;
        r = n % w;
        if (cap_count[s][b][r] != walks)
          return $sformatf("stream %0d position %0d (bank %0d row %0d) written %0d times in %0d walks", s,
                           n, b, r, cap_count[s][b][r], walks);
        if (cap[s][b][r] != d[s][n])
          return $sformatf("stream %0d position %0d (bank %0d row %0d) expected %0d seen %0d", s, n, b, r,
                           d[s][n], cap[s][b][r]);
      end
      for (int b = 0; b < LANES; b++) begin
        for (int r = w; r < SEG_MAX; r++) begin
          if (cap_count[s][b][r] != 0) return $sformatf("stream %0d bank %0d row %0d beyond W written", s, b, r);
        end
      end
      for (int i = 0; i < 4; i++) begin
        if (cap_tail_count[4 * s + i] != walks)
          return $sformatf("tail %0d written %0d times in %0d walks", 4 * s + i, cap_tail_count[4 * s + i],
                           walks);
        if (cap_tail[4 * s + i] != d[s][j.k + i])
          return $sformatf("tail %0d expected %0d seen %0d", 4 * s + i, d[s][j.k + i], cap_tail[4 * s + i]);
      end
    end
    return "";
  endfunction

  // SB_OUT holds the new values, and a separate SB_IN is left as it was
  function automatic string check_soft_buffer(job_cfg_t j, input byte sb_old[], input byte sb_new[]);
    bit shared;
    shared = j.harq && (j.sb_in_addr == j.sb_addr);
    for (int q = -int'(GUARD); q < j.ncb + int'(GUARD); q++) begin
      byte seen;
      byte expected;
      seen = mem_read(j.sb_addr + q);
      if (q < 0 || q >= j.ncb) expected = GUARD_VALUE;
      else if (j.sb_write) expected = sb_new[q];
      else expected = shared ? sb_old[q] : GUARD_VALUE;
      if (seen != expected)
        return $sformatf("soft-buffer output byte %0d expected %0d seen %0d", q, expected, seen);
      if (j.harq && !shared) begin
        seen = mem_read(j.sb_in_addr + q);
        expected = (q < 0 || q >= j.ncb) ? GUARD_VALUE : sb_old[q];
        if (seen != expected)
          return $sformatf("soft-buffer input byte %0d changed from %0d to %0d", q, expected, seen);
      end
    end
    return "";
  endfunction

  // Every walk reads [k0, Ncb) and then [0, k0), SB_IN in the first walk of a HARQ job and
  // SB_OUT after all write responses of the walk before
  function automatic string check_stored_reads(job_cfg_t j, int walks);
    int expected;
    int start;
    start = stn_rm_model::k0(j.k, j.ncb, j.rv);
    expected = 2 * (walks - 1 + int'(j.harq));
    if (sbr_commands != expected || sbr_commands_done != expected)
      return $sformatf("%0d soft-buffer read commands, %0d finished, expected %0d", sbr_commands,
                       sbr_commands_done, expected);
    for (int i = 0; i < sbr_commands; i++) begin
      int walk;
      int unsigned base;
      walk = i / 2 + (j.harq ? 0 : 1);
      base = (walk == 0) ? j.sb_in_addr : j.sb_addr;
      if (sbr_cmd_addrs[i] != base + ((i % 2 == 0) ? start : 0))
        return $sformatf("soft-buffer read %0d at 0x%0h", i, sbr_cmd_addrs[i]);
      if (sbr_writes_done_at_cmd[i] < 2 * walk)
        return $sformatf("soft-buffer read %0d of walk %0d issued after %0d finished writes", i, walk + 1,
                         sbr_writes_done_at_cmd[i]);
    end
    return "";
  endfunction

  function automatic void random_soft_buffer(int ncb, output byte sb[]);
    sb = new[ncb];
    foreach (sb[q]) sb[q] = chance(70) ? byte'($signed($urandom_range(62)) - 31) : byte'($urandom_range(255));
  endfunction

  // A job that must complete; returns the cycle count from start to done
  task automatic run_ok(input job_cfg_t j, output int cycles);
    byte sb_old[];
    byte sb_new[];
    random_soft_buffer(j.ncb, sb_old);
    run_harq(j, sb_old, sb_new, cycles);
  endtask

  // A job that must complete, with the stored soft buffer given and the new one returned
  task automatic run_harq(input job_cfg_t j, input byte sb_old[], output byte sb_new[], output int cycles);
    byte llr[];
    byte model_sb[];
    byte model_old[];
    int d0[];
    int d1[];
    int d2[];
    int m0[];
    int m1[];
    int m2[];
    int walks;
    bit timed_out;
    string problem;
    string name;
    name = $sformatf("%s (K %0d F %0d E %0d Ncb %0d rv %0d harq %0d sb_write %0d)", j.name, j.k, j.f, j.e,
                     j.ncb, j.rv, j.harq, j.sb_write);
    launch(j, sb_old, llr);
    walks = expect_walks(j, llr, sb_old, d0, d1, d2, sb_new);
    if (walks > 1) name = $sformatf("%s, %0d walks", name, walks);
    wait_done(cycles, timed_out);
    load_cycles = int'(cycle - fetch_at);
    problem = "";
    if (timed_out) begin
      problem = "no done within the watchdog";
    end else if (status != STATUS_OK) begin
      problem = $sformatf("status %s", status.name());
    end else if (first_fetches != 1) begin
      problem = $sformatf("%0d first-fetch pulses", first_fetches);
    end else if (sb_write_issued != j.sb_write) begin
      problem = $sformatf("sb_write_issued %0d", sb_write_issued);
    end else if (sb_commands_done != (j.sb_write ? 2 * walks : 0) || sb_commands != sb_commands_done) begin
      problem = $sformatf("%0d soft-buffer commands, %0d finished, %0d walks", sb_commands, sb_commands_done,
                          walks);
    end else if (llr_commands != 1) begin
      problem = $sformatf("%0d LLR read commands", llr_commands);
    end else if (!streams_idle()) begin
      problem = "done with a stream still running";
    end else if (cb_reads != ld_values) begin
      problem = $sformatf("%0d column-buffer reads for %0d load values", cb_reads, ld_values);
    end
    if (problem == "") problem = check_stored_reads(j, walks);
    if (problem == "") problem = check_load(j, walks, d0, d1, d2);
    if (problem == "") problem = check_soft_buffer(j, sb_old, sb_new);

    // The reference model must give the same values
    if (problem == "") begin
      model_old = new[0];
      if (j.harq) begin
        model_old = new[j.ncb];
        foreach (model_old[q]) model_old[q] = sb_old[q];
      end
      stn_rm_model::recover(j.k, j.f, j.e, j.ncb, j.rv, j.perm, llr, model_old, m0, m1, m2, model_sb);
      for (int n = 0; n < j.k + 4; n++) begin
        if (problem == "" && (m0[n] != d0[n] || m1[n] != d1[n] || m2[n] != d2[n]))
          problem = $sformatf("testbench and model disagree at position %0d", n);
      end
      foreach (model_sb[q]) begin
        if (problem == "" && model_sb[q] != sb_new[q])
          problem = $sformatf("testbench and model disagree at soft-buffer byte %0d", q);
      end
    end
    if (problem != "") problem = $sformatf("seed %0d: %s", seed, problem);
    report(name, problem);
    @(posedge clk);
    if (timed_out) reset_dut(4);
  endtask

  // A job with an injected stream error
  task automatic run_error(input job_cfg_t j, input status_e expected);
    byte llr[];
    byte sb_old[];
    int cycles;
    bit timed_out;
    string problem;
    string name;
    name = $sformatf("%s (K %0d E %0d Ncb %0d rv %0d harq %0d)", j.name, j.k, j.e, j.ncb, j.rv, j.harq);
    random_soft_buffer(j.ncb, sb_old);
    launch(j, sb_old, llr);
    wait_done(cycles, timed_out);
    problem = "";
    if (timed_out) begin
      problem = "no done within the watchdog";
    end else if (status != expected) begin
      problem = $sformatf("status %s, expected %s", status.name(), expected.name());
    end else if (!streams_idle()) begin
      problem = "done before both streams finished";
    end else if (expected != STATUS_AXI_LLR_RD && rd_left_at_error > 8 && llr_aborts != 1) begin
      problem = $sformatf("LLR read with %0d beats left not aborted", rd_left_at_error);
    end else if (expected == STATUS_AXI_SB_RD && wr_live_at_error && !aborted_once(sb_aborts)) begin
      problem = "running soft-buffer write not aborted after the read error";
    end else if (expected != STATUS_AXI_SB_RD && stored_live_at_error &&
                 !aborted_once(sbr_aborts)) begin
      problem = "running soft-buffer read not aborted";
    end else if (expected == STATUS_AXI_LLR_RD && wr_live_at_error && !aborted_once(sb_aborts)) begin
      problem = "running soft-buffer write not aborted";
    end else if (expected == STATUS_AXI_LLR_RD && !wr_live_at_error && sb_commands != sb_commands_done) begin
      problem = "soft-buffer command issued after the read error";
    end else if (busy) begin
      problem = "busy after done";
    end
    if (problem != "") problem = $sformatf("seed %0d: %s", seed, problem);
    report(name, problem);
    @(posedge clk);
    if (timed_out) reset_dut(4);
  endtask

  // A running command is aborted, and the second command of a walk, if it was waiting to be
  // accepted, gets an abort of its own
  function automatic bit aborted_once(int aborts);
    return aborts == 1 || aborts == 2;
  endfunction

  // TESTS
  task automatic test_rv_and_sizes();
    int cycles;
    int ks[5] = '{40, 512, 1056, 3200, 6144};
    foreach (ks[i]) begin
      for (int rv = 0; rv < 4; rv++) begin
        int k;
        int kw;
        job_cfg_t j;
        k = ks[i];
        kw = 96 * rows_of(k);
        j = make_job($sformatf("rv%0d", rv), k, 0, kw, max_e(k, 0, kw), rv);
        if (k == 6144 && rv != 0) j.streams = fast_streams();
        run_ok(j, cycles);
      end
    end
  endtask

  task automatic test_filler();
    int cycles;
    int ks[4] = '{40, 104, 1024, 6144};
    foreach (ks[i]) begin
      int k;
      int f;
      int kw;
      job_cfg_t j;
      k = ks[i];
      kw = 96 * rows_of(k);
      f = (k == 40) ? 12 : (k == 104 ? 60 : 1 + $urandom_range(k / 3));
      j = make_job("filler", k, f, kw, max_e(k, f, kw), $urandom_range(3));
      shuffle_perm(j.perm);
      run_ok(j, cycles);
    end
  endtask

  task automatic test_short_ncb();
    int cycles;
    for (int i = 0; i < 6; i++) begin
      int k;
      int kpi;
      int ncb;
      int f;
      job_cfg_t j;
      k = k_of_index(8'($urandom_range(187)));
      kpi = 32 * rows_of(k);
      ncb = (i == 0) ? kpi : (i == 1) ? kpi + 1 : kpi + $urandom_range(2 * kpi - 1);
      f = (i % 2 == 1) ? $urandom_range(k / 4) : 0;
      if (max_e(k, f, ncb) < 1) f = 0;
      j = make_job("ncb_below_kw", k, f, ncb, max_e(k, f, ncb), i % 4);
      run_ok(j, cycles);
    end
  endtask

  task automatic test_short_e();
    int cycles;
    for (int i = 0; i < 4; i++) begin
      int k;
      int kw;
      job_cfg_t j;
      k = k_of_index(8'($urandom_range(187)));
      kw = 96 * rows_of(k);
      j = make_job("e_below_nonnull", k, 0, kw, 1 + $urandom_range(max_e(k, 0, kw) - 2), i);
      if (i == 0) j.e = 1;
      run_ok(j, cycles);
    end
  endtask

  task automatic test_random(int count);
    int cycles;
    for (int i = 0; i < count; i++) begin
      int k;
      int kpi;
      int ncb;
      int f;
      int e;
      job_cfg_t j;
      k = k_of_index(8'($urandom_range(187)));
      kpi = 32 * rows_of(k);
      ncb = kpi + $urandom_range(2 * kpi);
      f = chance(40) ? $urandom_range(k / 8) : 0;
      if (max_e(k, f, ncb) < 1) f = 0;
      e = chance(50) ? max_e(k, f, ncb) : 1 + $urandom_range(max_e(k, f, ncb) - 1);
      j = make_job("random", k, f, ncb, e, $urandom_range(3));
      if (chance(50)) shuffle_perm(j.perm);
      j.sb_write = chance(80);
      run_ok(j, cycles);
    end
  endtask

  // Addresses that are not word aligned still give every byte in place. With Ncb = KW the
  // first soft-buffer command can end with bytes in two words right before the second starts.
  task automatic test_unaligned();
    int cycles;
    for (int i = 0; i < 8; i++) begin
      int k;
      int kw;
      job_cfg_t j;
      k = (i == 0) ? 1056 : k_of_index(8'($urandom_range(100)));
      kw = 96 * rows_of(k);
      j = make_job("unaligned", k, 0, kw, max_e(k, 0, kw), $urandom_range(3));
      j.llr_addr += 1 + $urandom_range(6);
      j.sb_addr += 1 + $urandom_range(6);
      run_ok(j, cycles);
    end
  endtask

  task automatic test_budget();
    int cycles;
    job_cfg_t j;
    j = make_job("budget", 6144, 0, 18528, 18444, 0);
    j.streams = fast_streams();
    run_ok(j, cycles);
    measured_cycles = cycles;
    $display("MEASURE K 6144 E 18444 Ncb 18528 load cycles %0d (budget %0d)", cycles, BUDGET_CYCLES);
    report("budget K 6144 first transmission", cycles <= int'(BUDGET_CYCLES) ? "" :
           $sformatf("seed %0d: %0d cycles, budget %0d", seed, cycles, BUDGET_CYCLES));
  endtask

  // Retransmission load from the first LLR read request to done, through the DMA
  task automatic test_budget_harq();
    int rvs[2] = '{0, 2};
    foreach (rvs[i]) begin
      byte sb_old[];
      byte sb_new[];
      int cycles;
      job_cfg_t j;
      j = make_job($sformatf("budget_harq rv%0d", rvs[i]), 6144, 0, 18528, 18444, rvs[i]);
      j.harq = 1'b1;
      j.streams = fast_streams();
      random_soft_buffer(j.ncb, sb_old);
      run_harq(j, sb_old, sb_new, cycles);
      $display("MEASURE HARQ K 6144 E 18444 Ncb 18528 rv %0d load cycles %0d (budget %0d)", rvs[i],
               load_cycles, HARQ_BUDGET_CYCLES);
      report($sformatf("budget K 6144 retransmission rv %0d", rvs[i]),
             load_cycles <= int'(HARQ_BUDGET_CYCLES) ? "" :
             $sformatf("seed %0d: %0d cycles, budget %0d", seed, load_cycles, HARQ_BUDGET_CYCLES));
    end
  endtask

`ifdef RATEDM_DMA
  // Every redundancy version and a short job through the DMA, for the beat and strobe rules
  task automatic test_dma_jobs();
    int cycles;
    job_cfg_t j;
    for (int rv = 1; rv < 4; rv++) begin
      j = make_job($sformatf("dma_rv%0d", rv), 6144, 0, 18528, 18444, rv);
      j.streams = fast_streams();
      run_ok(j, cycles);
    end
    j = make_job("dma_short", 40, 4, 180, max_e(40, 4, 180), 2);
    j.sb_addr += 3;
    run_ok(j, cycles);
    j = make_job("dma_harq_shared", 1056, 8, 3000, 2000, 3);
    j.harq = 1'b1;
    j.sb_in_addr = j.sb_addr;
    run_ok(j, cycles);
    j = make_job("dma_repetition", 40, 12, 150, 1200, 1);
    j.harq = 1'b1;
    j.loud = 1'b1;
    run_ok(j, cycles);
    j = make_job("dma_repetition", 6144, 0, 18528, 32767, 3);
    j.harq = 1'b1;
    run_ok(j, cycles);
  endtask
`else
  task automatic test_read_error();
    int ks[3] = '{40, 1056, 6144};
    foreach (ks[i]) begin
      int k;
      int kw;
      int beats;
      job_cfg_t j;
      k = ks[i];
      kw = 96 * rows_of(k);
      j = make_job("llr_read_error", k, 0, kw, max_e(k, 0, kw), $urandom_range(3));
      beats = (j.e + 7) / 8;
      j.streams.read_err_beat = (i == 0) ? 0 : beats / 3 + $urandom_range(beats / 3);
      run_error(j, STATUS_AXI_LLR_RD);
    end
  endtask

  // A read error on the first beat lands in every cycle of the set-up, the start of the
  // soft-buffer command included
  task automatic test_read_error_setup();
    for (int rv = 0; rv < 2; rv++) begin
      for (int delay = 0; delay < 12; delay++) begin
        job_cfg_t j;
        j = make_job($sformatf("llr_read_error_setup delay %0d", delay), 40, 0, 192, 132, rv);
        j.streams = fast_streams();
        j.streams.read_latency = 0;
        j.streams.read_err_beat = 0;
        j.streams.read_err_delay = delay;
        run_error(j, STATUS_AXI_LLR_RD);
      end
    end
  endtask

  task automatic test_write_error();
    int ks[3] = '{40, 1056, 6144};
    foreach (ks[i]) begin
      int k;
      int kw;
      job_cfg_t j;
      k = ks[i];
      kw = 96 * rows_of(k);
      j = make_job("sb_write_error", k, 0, kw, max_e(k, 0, kw), $urandom_range(3));
      j.streams.write_err_cmd = (i == 2) ? 1 : 0;
      j.streams.write_err_beat = (i == 0) ? 0 : $urandom_range(20);
      run_error(j, STATUS_AXI_SB_WR);
    end
  endtask

  // A soft-buffer read error in either command of the first walk, and in the read-back of a
  // later walk
  task automatic test_stored_read_error();
    int ks[3] = '{40, 1056, 6144};
    foreach (ks[i]) begin
      int k;
      int kw;
      job_cfg_t j;
      k = ks[i];
      kw = 96 * rows_of(k);
      j = make_job("stored_read_error", k, 0, kw, max_e(k, 0, kw), $urandom_range(3));
      j.harq = 1'b1;
      j.streams.stored_err_cmd = (i == 1) ? 1 : 0;
      j.streams.stored_err_beat = (i == 0) ? 0 : $urandom_range(8);
      run_error(j, STATUS_AXI_SB_RD);
    end
    for (int i = 0; i < 3; i++) begin
      job_cfg_t j;
      j = make_job("stored_read_error_repeat", 1056, 8, 3264, 9000, i);
      j.harq = i != 1;
      j.streams.stored_err_cmd = (j.harq ? 2 : 0) + i % 2;
      j.streams.stored_err_beat = $urandom_range(30);
      run_error(j, STATUS_AXI_SB_RD);
    end
  endtask

  // A write error in the second walk of a repeated job
  task automatic test_repeat_write_error();
    for (int i = 0; i < 2; i++) begin
      job_cfg_t j;
      j = make_job("sb_write_error_repeat", 1056, 0, 3264, 8000, 2);
      j.harq = i == 1;
      j.streams.write_err_cmd = 2 + i;
      j.streams.write_err_beat = $urandom_range(20);
      run_error(j, STATUS_AXI_SB_WR);
    end
  endtask

  // Reset in mid-job, then a job started in the first cycle after reset
  task automatic test_reset();
    byte llr[];
    byte sb_old[];
    int cycles;
    job_cfg_t j;
    j = make_job("reset_mid_job", 6144, 0, 18528, 18444, 2);
    random_soft_buffer(j.ncb, sb_old);
    launch(j, sb_old, llr);
    wait_cycles(700 + $urandom_range(1000));
    reset_dut(3);
    report("outputs low during reset", reset_violations == 0 ? "" :
           $sformatf("seed %0d: %0d cycles with a valid or ready high in reset", seed, reset_violations));

    // The same in the second walk of a HARQ job with repetition
    j = make_job("reset_mid_repetition", 1056, 8, 3264, 9000, 3);
    j.harq = 1'b1;
    j.streams = fast_streams();
    random_soft_buffer(j.ncb, sb_old);
    launch(j, sb_old, llr);
    wait_cycles(1500 + $urandom_range(300));
    reset_dut(3);
    report("outputs low during reset in a repeated walk", reset_violations == 0 ? "" :
           $sformatf("seed %0d: %0d cycles with a valid or ready high in reset", seed, reset_violations));
    j = make_job("first_cycle_after_reset", 1056, 16, 96 * rows_of(1056), max_e(1056, 16, 96 * rows_of(1056)), 3);
    run_ok(j, cycles);
    j = make_job("after_reset_full", 6144, 0, 18528, 18444, 1);
    j.streams = fast_streams();
    run_ok(j, cycles);
  endtask
`endif


  // HARQ COMBINING AND REPETITION
  // Four transmissions in the order rv 0, 2, 3, 1 combine into one soft buffer. Loud channel
  // bytes make most sums saturate, and the later versions start near the end of the buffer
  // and wrap past Ncb. The second transmission combines in place, SB_IN equal to SB_OUT.
  task automatic test_harq_sequence();
    int ks[3] = '{40, 6144, 0};
    int rvs[4] = '{0, 2, 3, 1};
    foreach (ks[i]) begin
      byte sb_old[];
      byte sb_new[];
      int k;
      int f;
      int ncb;
      int kw;
      int saturated;
      k = (ks[i] == 0) ? k_of_index(8'($urandom_range(187))) : ks[i];
      kw = 96 * rows_of(k);
      f = (i == 2) ? $urandom_range(k / 8) : 0;
      ncb = (i == 1) ? kw : kw - $urandom_range(kw / 4);
      sb_old = new[ncb];
      saturated = 0;
      for (int t = 0; t < 4; t++) begin
        int cycles;
        job_cfg_t j;
        j = make_job($sformatf("harq_sequence tx %0d", t + 1), k, f, ncb, max_e(k, f, ncb), rvs[t]);
        if (max_e(k, f, ncb) > 64) j.e = max_e(k, f, ncb) / 2 + $urandom_range(max_e(k, f, ncb) / 2);
        j.harq = t > 0;
        j.loud = 1'b1;
        if (t == 1) j.sb_in_addr = j.sb_addr;
        if (k == 6144) j.streams = fast_streams();
        run_harq(j, sb_old, sb_new, cycles);
        sb_old = sb_new;
      end
      foreach (sb_old[q]) saturated += (sb_old[q] == CH_MAX) || (sb_old[q] == -CH_MAX);
      report($sformatf("harq_sequence K %0d saturates", k), saturated > ncb / 4 ? "" :
             $sformatf("seed %0d: only %0d of %0d positions at the limit", seed, saturated, ncb));
    end
  endtask

  task automatic test_harq_random(int count);
    int cycles;
    for (int i = 0; i < count; i++) begin
      int k;
      int kpi;
      int ncb;
      int f;
      job_cfg_t j;
      k = k_of_index(8'($urandom_range(187)));
      kpi = 32 * rows_of(k);
      ncb = kpi + $urandom_range(2 * kpi);
      f = chance(40) ? $urandom_range(k / 8) : 0;
      if (max_e(k, f, ncb) < 1) f = 0;
      j = make_job("harq_random", k, f, ncb, 1 + $urandom_range(max_e(k, f, ncb) - 1), $urandom_range(3));
      j.harq = 1'b1;
      j.sb_write = chance(75);
      j.loud = chance(50);
      if (chance(20)) begin
        j.sb_addr += 1 + $urandom_range(6);
        j.sb_in_addr += 1 + $urandom_range(6);
      end
      if (chance(30)) j.sb_in_addr = j.sb_addr;
      if (chance(50)) shuffle_perm(j.perm);
      run_ok(j, cycles);
    end
  endtask

  // E of two to many times the buffer, with and without a stored soft buffer
  task automatic test_repetition();
    int cycles;
    job_cfg_t j;
    j = make_job("repetition", 40, 0, 192, 2 * 192, 0);
    run_ok(j, cycles);
    j = make_job("repetition", 40, 12, 192, 7 * 192 + 5, 2);
    j.harq = 1'b1;
    j.loud = 1'b1;
    run_ok(j, cycles);
    j = make_job("repetition", 40, 4, 100, 30000, 3);
    j.streams = fast_streams();
    shuffle_perm(j.perm);
    run_ok(j, cycles);
    j = make_job("repetition", 40, 39, 64, 1000, 1);
    j.harq = 1'b1;
    run_ok(j, cycles);
    j = make_job("repetition", 6144, 0, 18528, 32767, 2);
    j.harq = 1'b1;
    j.loud = 1'b1;
    j.streams = fast_streams();
    run_ok(j, cycles);
    j = make_job("repetition", 6144, 100, 12000, 2 * 12000 + 17, 1);
    j.streams = fast_streams();
    shuffle_perm(j.perm);
    run_ok(j, cycles);

    // E at the walk boundaries: N, N + 1 and 2N, where N counts the non-null positions
    for (int i = 0; i < 3; i++) begin
      int stream[];
      int index[];
      int nonnull;
      int k;
      int ncb;
      k = (i == 0) ? 40 : k_of_index(8'($urandom_range(150)));  // 2N stays below 32,768
      ncb = 32 * rows_of(k) + $urandom_range(64 * rows_of(k) - 1);
      j = make_job("", k, (i == 2) ? 4 : 0, ncb, 0, $urandom_range(3));
      stn_rm_model::cb_map(j.k, j.f, j.perm, stream, index);
      nonnull = 0;
      for (int q = 0; q < j.ncb; q++) nonnull += (stream[q] >= 0);
      j.harq = i != 1;
      j.name = "repetition_boundary E = N";
      j.e = nonnull;
      run_ok(j, cycles);
      j.name = "repetition_boundary E = N + 1";
      j.e = nonnull + 1;
      run_ok(j, cycles);
      j.name = "repetition_boundary E = 2N";
      j.e = 2 * nonnull;
      run_ok(j, cycles);
    end

    for (int i = 0; i < 6; i++) begin
      int k;
      int kpi;
      int ncb;
      int f;
      k = k_of_index(8'($urandom_range(80)));
      kpi = 32 * rows_of(k);
      ncb = kpi + $urandom_range(2 * kpi);
      f = chance(50) ? $urandom_range(k / 4) : 0;
      j = make_job("repetition_random", k, f, ncb, 0, $urandom_range(3));
      j.e = ncb + $urandom_range(4 * ncb);
      if (j.e > 32767) j.e = 32767;
      j.harq = chance(50);
      j.loud = chance(50);
      if (j.harq && chance(40)) j.sb_in_addr = j.sb_addr;
      if (chance(50)) shuffle_perm(j.perm);
      run_ok(j, cycles);
    end
  endtask

  // HARQ COMBINING ARITHMETIC
  // First transmissions tie the stored value to zero, so the saturating sum of a stored and a
  // fresh value is checked here over every pair of the LLR range
  task automatic test_combine();
    string problem;
    problem = "";
    for (int stored = -CH_MAX; stored <= CH_MAX; stored++) begin
      for (int fresh = -CH_MAX; fresh <= CH_MAX; fresh++) begin
        int seen;
        int expected;
        seen = int'(stn_ratedm_pkg::combine(stn_ratedm_pkg::llr_t'(stored),
                                            stn_ratedm_pkg::llr_t'(fresh)));
        expected = stn_rm_model::sat(stored + fresh, CH_MAX);
        if (problem == "" && seen != expected) begin
          problem = $sformatf("%0d + %0d gives %0d, expected %0d", stored, fresh, seen, expected);
        end
      end
    end
    report("combine", problem);
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    reset_violations = 0;
    passed = 0;
    failed = 0;
    cfg = fast_streams();
    start = 1'b0;
    desc = '0;
    perm = '0;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);

    if (!$value$plusargs("TEST=%s", only)) only = "";
`ifdef RATEDM_DMA
    test_budget();
    test_budget_harq();
    test_dma_jobs();
`else
    if (only == "" || only == "combine") test_combine();
    if (only == "" || only == "budget") test_budget();
    if (only == "" || only == "rv") test_rv_and_sizes();
    if (only == "" || only == "filler") test_filler();
    if (only == "" || only == "ncb") test_short_ncb();
    if (only == "" || only == "e") test_short_e();
    if (only == "" || only == "unaligned") test_unaligned();
    if (only == "" || only == "random") test_random(40);
    if (only == "" || only == "harq") test_harq_sequence();
    if (only == "" || only == "harq") test_harq_random(30);
    if (only == "" || only == "repetition") test_repetition();
    if (only == "" || only == "read_error") test_read_error();
    if (only == "" || only == "read_error") test_read_error_setup();
    if (only == "" || only == "write_error") test_write_error();
    if (only == "" || only == "stored_read_error") test_stored_read_error();
    if (only == "" || only == "write_error") test_repeat_write_error();
    if (only == "" || only == "reset") test_reset();
`endif

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "stn_ratedm unit test failed");
    $finish;
  end

endmodule
