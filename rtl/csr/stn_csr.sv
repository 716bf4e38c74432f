// Host registers, descriptor ring, completion queue and interrupt.
module stn_csr
  import stn_pkg::*;
#(
    parameter int unsigned SLOTS = RING_SLOTS,  // ring slots in use, a power of two
    localparam int unsigned PROT_W = 3,
    localparam int unsigned RESP_W = 2,
    localparam int unsigned BYTE_W = 8,
    localparam int unsigned STRB_W = AXIL_DATA_W / BYTE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-LITE
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [     PROT_W-1:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [     STRB_W-1:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [     RESP_W-1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [     PROT_W-1:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [     RESP_W-1:0] o_axil_rresp,

    output logic o_irq,

    // DISPATCH
    output logic               o_desc_valid,
    input  logic               i_desc_ready,
    output desc_t              o_desc,
    output logic  [SLOT_W-1:0] o_desc_slot,

    // JOB REPORTS
    input  logic               i_cmpl_valid,
    output logic               o_cmpl_ready,
    input  cmpl_t              i_cmpl,
    input  logic  [SLOT_W-1:0] i_cmpl_slot,

    output logic [SUBBLOCK_COLS-1:0][PERM_W-1:0] o_perm
);

  // ADDRESS LAYOUT
  localparam int unsigned BYTE_SEL_W = $clog2(STRB_W);  // byte within a register word
  localparam int unsigned WORD_SEL_W = $clog2(DESC_WORDS);
  localparam int unsigned RING_SLOT_W = $clog2(SLOTS);
  localparam int unsigned RING_IDX_W = RING_SLOT_W + 1;  // indices carry a wrap bit
  localparam int unsigned RING_ADDR_W = RING_SLOT_W + WORD_SEL_W;
  localparam int unsigned SLOT_LSB = WORD_SEL_W + BYTE_SEL_W;
  localparam int unsigned AREA_LSB = SLOT_LSB + SLOT_W;  // DESC and CMPL areas of 1 KB
  localparam int unsigned PERM_IDX_W = $clog2(SUBBLOCK_COLS);
  localparam int unsigned PERM_AREA_LSB = PERM_IDX_W + BYTE_SEL_W;
  localparam int unsigned CMPL_USED = CMPL_ACC_BASE + ACC_COUNTERS;
  // Widest register field
  localparam int unsigned REG_BITS_W = (RING_IDX_W > PERM_W) ? RING_IDX_W : PERM_W;

  // REGISTER FIELDS
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_HALTED = 1;
  localparam int unsigned IRQ_ENABLE_BIT = 0;
  localparam int unsigned IRQ_PENDING_BIT = 0;
  localparam int unsigned HALT_HALTED = 0;
  localparam int unsigned HALT_IDX_LSB = 8;
  localparam int unsigned RESUME_BIT = 0;

  // COMPLETION RESULT FIELDS
  localparam int unsigned RESULT_STOP_LSB = 8;
  localparam int unsigned RESULT_CRC_LSB = 10;
  localparam int unsigned RESULT_SB_INVALID = 12;
  localparam int unsigned RESULT_HALT = 13;
  localparam int unsigned RESULT_HALF_LSB = 16;
  localparam int unsigned RESULT_W = RESULT_HALF_LSB + HALF_W;

  // Standard column permutation of the sub-block interleaver
  // verilog_format: off
  localparam int unsigned PERM_RESET[SUBBLOCK_COLS] = '{
      0, 16, 8, 24, 4, 20, 12, 28,
      2, 18, 10, 26, 6, 22, 14, 30,
      1, 17, 9, 25, 5, 21, 13, 29,
      3, 19, 11, 27, 7, 23, 15, 31
  };
  // verilog_format: on

  typedef enum logic [3:0] {
    TARGET_NONE,
    TARGET_ID,
    TARGET_VERSION,
    TARGET_STATUS,
    TARGET_IRQ_ENABLE,
    TARGET_IRQ_STATUS,
    TARGET_RING_PI,
    TARGET_DISPATCH_IDX,
    TARGET_CQ_PI,
    TARGET_CQ_CI,
    TARGET_HALT,
    TARGET_RESUME,
    TARGET_PERM,
    TARGET_DESC,
    TARGET_CMPL
  } target_e;

  typedef enum logic [1:0] {
    SOURCE_VALUE,
    SOURCE_DESC,
    SOURCE_CMPL
  } read_source_e;

  typedef enum logic [1:0] {
    FETCH_EMPTY,
    FETCH_READ,
    FETCH_LAND,
    FETCH_FULL
  } fetch_state_e;

  function automatic target_e decode_target(input logic [AXIL_ADDR_W-1:BYTE_SEL_W] word_addr);
    logic [AXIL_ADDR_W-1:0] addr;
    addr = {word_addr, {BYTE_SEL_W{1'b0}}};
    if (addr[AXIL_ADDR_W-1:AREA_LSB] == REG_DESC_BASE[AXIL_ADDR_W-1:AREA_LSB]) begin
      return TARGET_DESC;
    end
    if (addr[AXIL_ADDR_W-1:AREA_LSB] == REG_CMPL_BASE[AXIL_ADDR_W-1:AREA_LSB]) begin
      return TARGET_CMPL;
    end
    if (addr[AXIL_ADDR_W-1:PERM_AREA_LSB] == REG_PERM_BASE[AXIL_ADDR_W-1:PERM_AREA_LSB]) begin
      return TARGET_PERM;
    end
    case (addr)
      REG_ID: return TARGET_ID;
      REG_VERSION: return TARGET_VERSION;
      REG_STATUS: return TARGET_STATUS;
      REG_IRQ_ENABLE: return TARGET_IRQ_ENABLE;
      REG_IRQ_STATUS: return TARGET_IRQ_STATUS;
      REG_RING_PI: return TARGET_RING_PI;
      REG_DISPATCH_IDX: return TARGET_DISPATCH_IDX;
      REG_CQ_PI: return TARGET_CQ_PI;
      REG_CQ_CI: return TARGET_CQ_CI;
      REG_HALT: return TARGET_HALT;
      REG_RESUME: return TARGET_RESUME;
      default: return TARGET_NONE;
    endcase
  endfunction

  function automatic logic [AXIL_DATA_W-1:0] strobe_mask(input logic [STRB_W-1:0] strb);
    logic [AXIL_DATA_W-1:0] mask;
    for (int unsigned b = 0; b < STRB_W; b++) begin
      mask[b*BYTE_W+:BYTE_W] = {BYTE_W{strb[b]}};
    end
    return mask;
  endfunction

  // Ring word after word 6 skips the reserved word 7
  function automatic logic [WORD_SEL_W-1:0] next_fetch_word(input logic [WORD_SEL_W-1:0] word);
    if (word == WORD_SEL_W'(DESC_ESD)) begin
      return WORD_SEL_W'(DESC_LLR_ADDR);
    end
    return word + 1'b1;
  endfunction

  // HOST REQUESTS
  logic wr_valid;
  logic [AXIL_ADDR_W-1:0] wr_addr;
  logic [AXIL_DATA_W-1:0] wr_data;
  logic [STRB_W-1:0] wr_strb;
  logic wr_error;
  logic rd_valid;
  logic [AXIL_ADDR_W-1:0] rd_addr;
  logic rd_issue;
  logic rd_return;
  logic [AXIL_DATA_W-1:0] rd_data;

  // WRITE DECODE
  target_e wr_target;
  logic [AXIL_DATA_W-1:0] wr_mask;
  logic [REG_BITS_W-1:0] wr_old;
  logic [REG_BITS_W-1:0] wr_merged;
  logic [REG_BITS_W-1:0] wr_field_mask;
  logic [RING_IDX_W-1:0] wr_index;
  logic [RING_SLOT_W-1:0] wr_slot;
  logic [RING_SLOT_W-1:0] wr_slot_offset;
  logic wr_slot_owned;
  logic [PERM_IDX_W-1:0] wr_perm_idx;
  logic wr_accept;
  logic wr_do;
  logic resume;

  // READ DECODE
  target_e rd_target;
  logic [RING_SLOT_W-1:0] rd_slot;
  logic [WORD_SEL_W-1:0] rd_word;
  logic [PERM_IDX_W-1:0] rd_perm_idx;
  logic rd_cmpl_lane;
  logic cmpl_collision;
  logic [AXIL_DATA_W-1:0] read_value;
  read_source_e read_source;
  logic read_error;
  logic read_pending_r;
  read_source_e read_source_r;
  logic [AXIL_DATA_W-1:0] read_value_r;
  logic read_error_r;
  logic [WORD_SEL_W-1:0] read_lane_r;

  // RING INDICES
  logic [RING_IDX_W-1:0] ring_pi_r;
  logic [RING_IDX_W-1:0] ring_pi_nxt;
  logic [RING_IDX_W-1:0] dispatch_idx_r;
  logic [RING_IDX_W-1:0] dispatch_idx_nxt;
  logic [RING_IDX_W-1:0] cq_pi_r;
  logic [RING_IDX_W-1:0] cq_pi_nxt;
  logic [RING_IDX_W-1:0] cq_ci_r;
  logic [RING_IDX_W-1:0] cq_ci_nxt;
  logic [RING_IDX_W-1:0] ring_occupancy;
  logic [RING_IDX_W-1:0] posted_count;
  logic [RING_IDX_W-1:0] new_ring_distance;
  logic ring_pi_ok;
  logic cq_ci_ok;
  logic busy;

  // CONTROL REGISTERS
  logic irq_enable_r;
  logic irq_enable_nxt;
  logic halted_r;
  logic halted_nxt;
  logic [RING_IDX_W-1:0] halt_idx_r;
  logic [RING_IDX_W-1:0] halt_idx_nxt;
  logic [SUBBLOCK_COLS-1:0][PERM_W-1:0] perm_r;
  logic [SUBBLOCK_COLS-1:0][PERM_W-1:0] perm_nxt;

  // SLOT STATE
  logic [SLOTS-1:0] dispatched_r;  // dispatched, not yet reported
  logic [SLOTS-1:0] dispatched_nxt;
  logic [SLOTS-1:0] reported_r;  // reported, not yet posted
  logic [SLOTS-1:0] reported_nxt;
  logic [SLOTS-1:0] cmpl_irq_r;
  logic [SLOTS-1:0] cmpl_irq_nxt;
  logic [SLOTS-1:0] posted_mask;
  logic irq_pending;
  logic irq_r;

  // JOB REPORTS
  logic [RING_SLOT_W-1:0] cmpl_slot;
  logic report_write;
  logic [RING_SLOT_W-1:0] report_offset;
  logic [RING_IDX_W-1:0] report_index;
  logic [RING_SLOT_W-1:0] head_slot;
  logic post;
  logic [AXIL_DATA_W-1:0] cmpl_wdata[CMPL_USED];
  logic [AXIL_DATA_W-1:0] cmpl_rdata[CMPL_WORDS];

  // DESCRIPTOR FETCH
  fetch_state_e fetch_state_r;
  fetch_state_e fetch_state_nxt;
  logic [WORD_SEL_W-1:0] fetch_word_r;
  logic [WORD_SEL_W-1:0] fetch_word_nxt;
  logic fetch_read;
  logic fetch_issue;
  logic desc_accept;
  logic [RING_SLOT_W-1:0] dispatch_slot;

  // RING RAM PORT
  logic desc_write;
  logic desc_read;
  logic [RING_ADDR_W-1:0] desc_host_addr;
  logic [AXIL_DATA_W-1:0] ring_ram_rdata;

  // Protection attributes and the byte offset within a word are ignored
  logic unused_bits;
  assign unused_bits = ^{
      i_axil_awprot, i_axil_arprot, wr_addr[BYTE_SEL_W-1:0], rd_addr[BYTE_SEL_W-1:0]
  };

  // AXI4-LITE FRONT END
  stn_csr_axil #(
      .STRB_W(STRB_W)
  ) u_axil (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_wr_valid    (wr_valid),
      .o_wr_addr     (wr_addr),
      .o_wr_data     (wr_data),
      .o_wr_strb     (wr_strb),
      .i_wr_error    (wr_error),
      .o_rd_valid    (rd_valid),
      .o_rd_addr     (rd_addr),
      .i_rd_issue    (rd_issue),
      .i_rd_return   (rd_return),
      .i_rd_data     (rd_data),
      .i_rd_error    (read_error_r)
  );

  // RING RULES
  assign ring_occupancy = ring_pi_r - cq_ci_r;
  assign posted_count = cq_pi_r - cq_ci_r;
  assign busy = (ring_pi_r != cq_pi_r);

  assign new_ring_distance = wr_index - cq_ci_r;
  assign ring_pi_ok = (new_ring_distance <= RING_IDX_W'(SLOTS))
                   && (new_ring_distance >= ring_occupancy);
  assign cq_ci_ok = (RING_IDX_W'(wr_index - cq_ci_r) <= posted_count);

  // HOST WRITE
  // A write executes in the cycle it is presented. Every register field sits in byte 0, and
  // its unstrobed bits keep their value.
  assign wr_target = decode_target(wr_addr[AXIL_ADDR_W-1:BYTE_SEL_W]);
  assign wr_mask = strobe_mask(wr_strb);
  assign wr_field_mask = wr_mask[REG_BITS_W-1:0];
  assign wr_merged = (wr_old & ~wr_field_mask) | (wr_data[REG_BITS_W-1:0] & wr_field_mask);
  assign wr_index = wr_merged[RING_IDX_W-1:0];
  assign wr_slot = wr_addr[SLOT_LSB+:RING_SLOT_W];
  assign wr_slot_offset = wr_slot - cq_ci_r[RING_SLOT_W-1:0];
  assign wr_slot_owned = ({1'b0, wr_slot_offset} < ring_occupancy);
  assign wr_perm_idx = wr_addr[PERM_AREA_LSB-1:BYTE_SEL_W];

  always_comb begin
    wr_old = '0;
    unique case (wr_target)
      TARGET_IRQ_ENABLE: wr_old[IRQ_ENABLE_BIT] = irq_enable_r;
      TARGET_RING_PI: wr_old[RING_IDX_W-1:0] = ring_pi_r;
      TARGET_CQ_CI: wr_old[RING_IDX_W-1:0] = cq_ci_r;
      TARGET_PERM: wr_old[PERM_W-1:0] = perm_r[wr_perm_idx];
      default: wr_old = '0;
    endcase
  end

  always_comb begin
    unique case (wr_target)
      TARGET_IRQ_ENABLE: wr_accept = 1'b1;
      TARGET_RESUME: wr_accept = 1'b1;
      TARGET_RING_PI: wr_accept = ring_pi_ok;
      TARGET_CQ_CI: wr_accept = cq_ci_ok;
      TARGET_PERM: wr_accept = !busy;
      TARGET_DESC: wr_accept = !wr_slot_owned;
      default: wr_accept = 1'b0;
    endcase
  end

  assign wr_error = !wr_accept;
  assign wr_do = wr_valid && wr_accept;
  assign resume = wr_do && (wr_target == TARGET_RESUME) && wr_merged[RESUME_BIT];
  assign desc_write = wr_do && (wr_target == TARGET_DESC);

  // HOST READ
  // Reads wait while a write is presented, so a write is served first. A completion read also
  // waits one cycle when a report writes the same slot, because the two-port wrapper forbids a
  // read and a write of one address in a cycle.
  assign rd_target = decode_target(rd_addr[AXIL_ADDR_W-1:BYTE_SEL_W]);
  assign rd_slot = rd_addr[SLOT_LSB+:RING_SLOT_W];
  assign rd_word = rd_addr[SLOT_LSB-1:BYTE_SEL_W];
  assign rd_perm_idx = rd_addr[PERM_AREA_LSB-1:BYTE_SEL_W];
  assign rd_cmpl_lane = (rd_target == TARGET_CMPL) && (rd_word < WORD_SEL_W'(CMPL_USED));
  assign cmpl_collision = rd_cmpl_lane && report_write && (cmpl_slot == rd_slot);
  assign rd_issue = rd_valid && !wr_valid && !cmpl_collision;
  assign desc_read = rd_issue && (rd_target == TARGET_DESC);

  always_comb begin
    read_value  = '0;
    read_source = SOURCE_VALUE;
    read_error  = 1'b0;
    unique case (rd_target)
      TARGET_ID: read_value = BLOCK_ID;
      TARGET_VERSION: read_value = BLOCK_VERSION;
      TARGET_STATUS: begin
        read_value[STATUS_BUSY]   = busy;
        read_value[STATUS_HALTED] = halted_r;
      end
      TARGET_IRQ_ENABLE: read_value[IRQ_ENABLE_BIT] = irq_enable_r;
      TARGET_IRQ_STATUS: read_value[IRQ_PENDING_BIT] = irq_pending;
      TARGET_RING_PI: read_value[RING_IDX_W-1:0] = ring_pi_r;
      TARGET_DISPATCH_IDX: read_value[RING_IDX_W-1:0] = dispatch_idx_r;
      TARGET_CQ_PI: read_value[RING_IDX_W-1:0] = cq_pi_r;
      TARGET_CQ_CI: read_value[RING_IDX_W-1:0] = cq_ci_r;
      TARGET_HALT: begin
        read_value[HALT_HALTED] = halted_r;
        read_value[HALT_IDX_LSB+:RING_IDX_W] = halt_idx_r;
      end
      TARGET_RESUME: read_value = '0;
      TARGET_PERM: read_value[PERM_W-1:0] = perm_r[rd_perm_idx];
      TARGET_DESC: read_source = SOURCE_DESC;
      TARGET_CMPL: read_source = SOURCE_CMPL;
      default: read_error = 1'b1;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
      read_source_r  <= SOURCE_VALUE;
      read_error_r   <= 1'b0;
      read_lane_r    <= '0;
    end else begin
      read_pending_r <= rd_issue;
      if (rd_issue) begin
        read_source_r <= read_source;
        read_error_r  <= read_error;
        read_lane_r   <= rd_word;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      read_value_r <= read_value;
    end
  end

  assign rd_return = read_pending_r;

  always_comb begin
    unique case (read_source_r)
      SOURCE_DESC: rd_data = ring_ram_rdata;
      SOURCE_CMPL: rd_data = cmpl_rdata[read_lane_r];
      default: rd_data = read_value_r;
    endcase
  end

  // DESCRIPTOR RING
  assign fetch_read = (fetch_state_r == FETCH_READ);
  assign desc_host_addr = desc_write ? {wr_slot, wr_addr[SLOT_LSB-1:BYTE_SEL_W]}
      : {rd_slot, rd_word};

  stn_csr_desc #(
      .SLOTS(SLOTS)
  ) u_desc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_host_wr    (desc_write),
      .i_host_rd    (desc_read),
      .i_host_addr  (desc_host_addr),
      .i_host_wdata (wr_data),
      .i_host_wmask (wr_mask),
      .o_rdata      (ring_ram_rdata),
      .i_fetch_rd   (fetch_read),
      .i_fetch_slot (dispatch_slot),
      .i_fetch_word (fetch_word_r),
      .o_fetch_issue(fetch_issue),
      .o_desc       (o_desc)
  );

  // DESCRIPTOR FETCH
  assign dispatch_slot = dispatch_idx_r[RING_SLOT_W-1:0];
  assign desc_accept   = o_desc_valid && i_desc_ready;

  always_comb begin
    fetch_state_nxt = fetch_state_r;
    fetch_word_nxt  = fetch_word_r;
    unique case (fetch_state_r)
      FETCH_EMPTY: begin
        if (ring_pi_r != dispatch_idx_r) begin
          fetch_state_nxt = FETCH_READ;
          fetch_word_nxt  = WORD_SEL_W'(DESC_CTRL);
        end
      end
      FETCH_READ: begin
        if (fetch_issue) begin
          fetch_word_nxt = next_fetch_word(fetch_word_r);
          if (fetch_word_r == WORD_SEL_W'(DESC_TAG)) begin
            fetch_state_nxt = FETCH_LAND;
          end
        end
      end
      FETCH_LAND: fetch_state_nxt = FETCH_FULL;
      FETCH_FULL: begin
        if (desc_accept) begin
          fetch_state_nxt = FETCH_EMPTY;
        end
      end
      default: fetch_state_nxt = FETCH_EMPTY;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_state_r <= FETCH_EMPTY;
      fetch_word_r  <= '0;
    end else begin
      fetch_state_r <= fetch_state_nxt;
      fetch_word_r  <= fetch_word_nxt;
    end
  end

  // The offer drops while halted, and a halting report is never sent with an accept
  assign o_desc_valid = i_rst_n && (fetch_state_r == FETCH_FULL) && !halted_r;
  assign o_desc_slot = SLOT_W'(dispatch_slot);

  // COMPLETION STORE
  // A report is taken in any cycle, so each used completion word has a lane of its own and
  // the whole entry is written in the report cycle.
  assign o_cmpl_ready = i_rst_n;
  assign cmpl_slot = i_cmpl_slot[RING_SLOT_W-1:0];
  assign report_write = i_cmpl_valid && o_cmpl_ready && dispatched_r[cmpl_slot];
  assign report_offset = cmpl_slot - cq_ci_r[RING_SLOT_W-1:0];
  assign report_index = cq_ci_r + RING_IDX_W'(report_offset);

  always_comb begin
    cmpl_wdata[CMPL_RESULT] = '0;
    cmpl_wdata[CMPL_RESULT][$bits(status_e)-1:0] = i_cmpl.status;
    cmpl_wdata[CMPL_RESULT][RESULT_STOP_LSB+:$bits(stop_reason_e)] = i_cmpl.stop;
    cmpl_wdata[CMPL_RESULT][RESULT_CRC_LSB+:$bits(crc_result_e)] = i_cmpl.crc;
    cmpl_wdata[CMPL_RESULT][RESULT_SB_INVALID] = i_cmpl.sb_invalid;
    cmpl_wdata[CMPL_RESULT][RESULT_HALT] = i_cmpl.halt;
    cmpl_wdata[CMPL_RESULT][RESULT_HALF_LSB+:HALF_W] = i_cmpl.half_iters;
    cmpl_wdata[CMPL_CYCLES] = i_cmpl.cycles;
    cmpl_wdata[CMPL_TAG] = i_cmpl.tag;
    for (int unsigned m = 0; m < ACC_COUNTERS; m++) begin
      cmpl_wdata[CMPL_ACC_BASE+m] = i_cmpl.access[m];
    end
  end

  for (genvar lane = 0; lane < CMPL_WORDS; lane++) begin : g_cmpl_lane
    if (lane < CMPL_USED) begin : g_used
      localparam int unsigned LANE_W = (lane == CMPL_RESULT) ? RESULT_W : AXIL_DATA_W;

      logic [LANE_W-1:0] lane_rdata;

      stn_ram_2p #(
          .DEPTH(SLOTS),
          .WIDTH(LANE_W)
      ) u_lane (
          .i_clk  (i_clk),
          .i_wr   (report_write),
          .i_waddr(cmpl_slot),
          .i_wdata(cmpl_wdata[lane][LANE_W-1:0]),
          .i_wmask({LANE_W{1'b1}}),
          .i_rd   (rd_issue && rd_cmpl_lane && (rd_word == WORD_SEL_W'(lane))),
          .i_raddr(rd_slot),
          .o_rdata(lane_rdata)
      );

      assign cmpl_rdata[lane] = AXIL_DATA_W'(lane_rdata);
    end else begin : g_reserved
      assign cmpl_rdata[lane] = '0;
    end
  end

  // COMPLETION QUEUE
  assign head_slot = cq_pi_r[RING_SLOT_W-1:0];
  assign post = reported_r[head_slot];

  always_comb begin
    dispatched_nxt = dispatched_r;
    reported_nxt   = reported_r;
    cmpl_irq_nxt   = cmpl_irq_r;
    if (desc_accept) begin
      dispatched_nxt[dispatch_slot] = 1'b1;
    end
    if (report_write) begin
      dispatched_nxt[cmpl_slot] = 1'b0;
      reported_nxt[cmpl_slot]   = 1'b1;
      cmpl_irq_nxt[cmpl_slot]   = i_cmpl.irq;
    end
    if (post) begin
      reported_nxt[head_slot] = 1'b0;
    end
  end

  // INDICES AND CONTROL
  assign ring_pi_nxt = (wr_do && (wr_target == TARGET_RING_PI)) ? wr_index : ring_pi_r;
  assign cq_ci_nxt = (wr_do && (wr_target == TARGET_CQ_CI)) ? wr_index : cq_ci_r;
  assign dispatch_idx_nxt = dispatch_idx_r + RING_IDX_W'(desc_accept);
  assign cq_pi_nxt = cq_pi_r + RING_IDX_W'(post);
  assign irq_enable_nxt = (wr_do && (wr_target == TARGET_IRQ_ENABLE)) ? wr_merged[IRQ_ENABLE_BIT]
      : irq_enable_r;

  always_comb begin
    perm_nxt = perm_r;
    if (wr_do && (wr_target == TARGET_PERM)) begin
      perm_nxt[wr_perm_idx] = wr_merged[PERM_W-1:0];
    end
  end

  // A halting report wins over a RESUME of the same cycle, so its halt is never lost. No
  // other halting report can arrive before RESUME, because dispatch holds behind a job that
  // can still halt.
  always_comb begin
    halted_nxt   = halted_r && !resume;
    halt_idx_nxt = halt_idx_r;
    if (report_write && i_cmpl.halt) begin
      halted_nxt   = 1'b1;
      halt_idx_nxt = report_index;
    end
  end

  // INTERRUPT
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      posted_mask[s] = {1'b0, RING_SLOT_W'(s) - cq_ci_r[RING_SLOT_W-1:0]} < posted_count;
    end
  end

  assign irq_pending = |(posted_mask & cmpl_irq_r);
  assign o_irq = i_rst_n && irq_r;

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_pi_r      <= '0;
      dispatch_idx_r <= '0;
      cq_pi_r        <= '0;
      cq_ci_r        <= '0;
      irq_enable_r   <= 1'b0;
      halted_r       <= 1'b0;
      halt_idx_r     <= '0;
      dispatched_r   <= '0;
      reported_r     <= '0;
      cmpl_irq_r     <= '0;
      irq_r          <= 1'b0;
      for (int unsigned i = 0; i < SUBBLOCK_COLS; i++) begin
        perm_r[i] <= PERM_W'(PERM_RESET[i]);
      end
    end else begin
      ring_pi_r      <= ring_pi_nxt;
      dispatch_idx_r <= dispatch_idx_nxt;
      cq_pi_r        <= cq_pi_nxt;
      cq_ci_r        <= cq_ci_nxt;
      irq_enable_r   <= irq_enable_nxt;
      halted_r       <= halted_nxt;
      halt_idx_r     <= halt_idx_nxt;
      dispatched_r   <= dispatched_nxt;
      reported_r     <= reported_nxt;
      cmpl_irq_r     <= cmpl_irq_nxt;
      irq_r          <= irq_pending && irq_enable_r;
      perm_r         <= perm_nxt;
    end
  end

  assign o_perm = perm_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [RING_IDX_W-1:0] dispatch_distance;
  logic [RING_IDX_W-1:0] unposted_count;

  assign dispatch_distance = dispatch_idx_r - cq_ci_r;
  assign unposted_count = dispatch_idx_r - cq_pi_r;

  a_ring_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_occupancy <= RING_IDX_W'(SLOTS));

  a_index_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      posted_count <= dispatch_distance && dispatch_distance <= ring_occupancy);

  a_unposted_jobs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      dispatched_r
  ) + $countones(
      reported_r
  ) == int'(unposted_count));

  a_slot_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dispatched_r & reported_r) == '0);

  // Exactly the slots from CQ_PI up to DISPATCH_IDX hold an unposted job
  logic [SLOTS-1:0] unposted_mask;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      unposted_mask[s] = {1'b0, RING_SLOT_W'(s) - cq_pi_r[RING_SLOT_W-1:0]} < unposted_count;
    end
  end

  a_slot_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dispatched_r | reported_r) == unposted_mask);

  a_report_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmpl_valid |-> dispatched_r[cmpl_slot]);

  a_post_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cq_pi_nxt != cq_pi_r |-> reported_r[head_slot] && !dispatched_r[head_slot]);

  a_offer_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid |-> dispatch_idx_r != ring_pi_r);

  a_fetch_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_state_r != FETCH_EMPTY |-> dispatch_idx_r != ring_pi_r);

  a_offer_not_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_valid |-> !halted_r);

  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid && !i_desc_ready |=>
      halted_r || (o_desc_valid && $stable(
      o_desc
  ) && $stable(
      o_desc_slot
  )));

  a_one_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmpl_valid && i_cmpl.halt |-> !halted_r);

  a_no_accept_with_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmpl_valid && i_cmpl.halt |-> !desc_accept);

  a_ready_out_of_reset :
  assert property (@(posedge i_clk) i_rst_n |-> o_cmpl_ready);

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_desc_valid && !o_cmpl_ready && !o_irq);

  // first cycle after a reset
  logic in_reset_r;

  always_ff @(posedge i_clk) begin
    in_reset_r <= !i_rst_n;
  end

  a_empty_after_reset :
  assert property (@(posedge i_clk) i_rst_n && in_reset_r |->
      ring_pi_r == '0 && dispatch_idx_r == '0 && cq_pi_r == '0 && cq_ci_r == '0 &&
      dispatched_r == '0 && reported_r == '0 && !halted_r && fetch_state_r == FETCH_EMPTY &&
      !o_irq);

  a_write_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> !wr_valid);

  // The oldest unposted job is posted within HEAD_WAIT_MAX cycles of reaching the head. The
  // longest legal job is a load of E = 32,767 over five positions a walk, 6,554 walks of the
  // soft buffer, which takes about 1.3 million cycles at full bus speed. The bound is over ten
  // times that, so it fires on a lost or stuck job and not on a slow memory.
  localparam int unsigned HEAD_WAIT_W = 24;
  localparam logic [HEAD_WAIT_W-1:0] HEAD_WAIT_MAX = '1;

  logic [HEAD_WAIT_W-1:0] head_wait_r;
  logic head_in_flight;

  assign head_in_flight = dispatched_r[head_slot] || reported_r[head_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || post) begin
      head_wait_r <= '0;
    end else if (head_in_flight && head_wait_r != HEAD_WAIT_MAX) begin
      head_wait_r <= head_wait_r + 1'b1;
    end
  end

  a_head_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_wait_r != HEAD_WAIT_MAX);
`endif

endmodule
