// Descriptor ring RAM and the parsed descriptor offered to dispatch.
module stn_csr_desc
  import stn_pkg::*;
#(
    parameter int unsigned SLOTS = RING_SLOTS,  // ring slots in use, a power of two
    localparam int unsigned RING_SLOT_W = $clog2(SLOTS),
    localparam int unsigned WORD_SEL_W = $clog2(DESC_WORDS),
    localparam int unsigned RING_ADDR_W = RING_SLOT_W + WORD_SEL_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // HOST PORT
    input  logic                   i_host_wr,
    input  logic                   i_host_rd,
    input  logic [RING_ADDR_W-1:0] i_host_addr,
    input  logic [AXIL_DATA_W-1:0] i_host_wdata,
    input  logic [AXIL_DATA_W-1:0] i_host_wmask,
    output logic [AXIL_DATA_W-1:0] o_rdata,       // one cycle after a read

    // FETCH
    input  logic                   i_fetch_rd,
    input  logic [RING_SLOT_W-1:0] i_fetch_slot,
    input  logic [ WORD_SEL_W-1:0] i_fetch_word,
    output logic                   o_fetch_issue, // the port went to the fetch

    output desc_t o_desc
);

  localparam int unsigned RING_WORDS = SLOTS * DESC_WORDS;

  // DESCRIPTOR FIELDS
  localparam int unsigned CTRL_TYPE = 0;
  localparam int unsigned CTRL_IRQ = 1;
  localparam int unsigned CTRL_HARQ = 2;
  localparam int unsigned CTRL_SB_WRITE = 3;
  localparam int unsigned CTRL_MODE = 4;
  localparam int unsigned CTRL_CRC_STOP = 5;
  localparam int unsigned CTRL_ESD = 6;
  localparam int unsigned CTRL_ITER_LSB = 8;
  localparam int unsigned CTRL_SIGN_LSB = 12;
  localparam int unsigned CTRL_SCALE_LSB = 16;
  localparam int unsigned CTRL_CRC_LEN_LSB = 24;
  localparam int unsigned CTRL_RV_LSB = 30;
  localparam int unsigned SIZE_F_LSB = 16;
  localparam int unsigned QPP_F2_LSB = 16;
  localparam int unsigned ESD_START_LSB = 8;

  logic                    ram_rd;
  logic  [RING_ADDR_W-1:0] ram_addr;
  logic  [AXIL_DATA_W-1:0] ram_rdata;
  logic                    capture_valid_r;
  logic  [ WORD_SEL_W-1:0] capture_word_r;
  desc_t                   desc_r;
  desc_t                   desc_nxt;

  // RAM PORT
  // Host accesses take the port first. Each host channel holds one access for several cycles,
  // so the fetch still advances.
  assign o_fetch_issue = i_fetch_rd && !i_host_wr && !i_host_rd;
  assign ram_rd = i_host_rd || o_fetch_issue;
  assign ram_addr = (i_host_wr || i_host_rd) ? i_host_addr : {i_fetch_slot, i_fetch_word};

  stn_ram_1p #(
      .DEPTH(RING_WORDS),
      .WIDTH(AXIL_DATA_W)
  ) u_ring_ram (
      .i_clk  (i_clk),
      .i_rd   (ram_rd),
      .i_wr   (i_host_wr),
      .i_addr (ram_addr),
      .i_wdata(i_host_wdata),
      .i_wmask(i_host_wmask),
      .o_rdata(ram_rdata)
  );

  assign o_rdata = ram_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_valid_r <= 1'b0;
      capture_word_r  <= '0;
    end else begin
      capture_valid_r <= o_fetch_issue;
      capture_word_r  <= i_fetch_word;
    end
  end

  // DESCRIPTOR PARSE
  always_comb begin
    desc_nxt = desc_r;
    if (capture_valid_r) begin
      unique case (capture_word_r)
        WORD_SEL_W'(DESC_CTRL): begin
          desc_nxt.job_type   = job_type_e'(ram_rdata[CTRL_TYPE]);
          desc_nxt.irq        = ram_rdata[CTRL_IRQ];
          desc_nxt.harq       = ram_rdata[CTRL_HARQ];
          desc_nxt.sb_write   = ram_rdata[CTRL_SB_WRITE];
          desc_nxt.mode       = dec_mode_e'(ram_rdata[CTRL_MODE]);
          desc_nxt.crc_stop   = ram_rdata[CTRL_CRC_STOP];
          desc_nxt.esd_en     = ram_rdata[CTRL_ESD];
          desc_nxt.iter_limit = ram_rdata[CTRL_ITER_LSB+:ITER_W];
          desc_nxt.sign_count = ram_rdata[CTRL_SIGN_LSB+:SIGN_W];
          desc_nxt.ext_scale  = ram_rdata[CTRL_SCALE_LSB+:SCALE_W];
          desc_nxt.crc_len    = ram_rdata[CTRL_CRC_LEN_LSB+:CRC_LEN_W];
          desc_nxt.rv         = ram_rdata[CTRL_RV_LSB+:RV_W];
        end
        WORD_SEL_W'(DESC_SIZE): begin
          desc_nxt.k = ram_rdata[K_W-1:0];
          desc_nxt.f = ram_rdata[SIZE_F_LSB+:K_W];
        end
        WORD_SEL_W'(DESC_QPP): begin
          desc_nxt.f1 = ram_rdata[QPP_F_W-1:0];
          desc_nxt.f2 = ram_rdata[QPP_F2_LSB+:QPP_F_W];
        end
        WORD_SEL_W'(DESC_E):           desc_nxt.e = ram_rdata[CB_W-1:0];
        WORD_SEL_W'(DESC_NCB):         desc_nxt.ncb = ram_rdata[CB_W-1:0];
        WORD_SEL_W'(DESC_CRC_POLY):    desc_nxt.crc_poly = ram_rdata[CRC_MAX-1:0];
        WORD_SEL_W'(DESC_ESD): begin
          desc_nxt.esd_threshold = ram_rdata[ESD_THRESH_W-1:0];
          desc_nxt.esd_start     = ram_rdata[ESD_START_LSB+:ITER_W];
        end
        WORD_SEL_W'(DESC_LLR_ADDR):    desc_nxt.llr_addr = ram_rdata;
        WORD_SEL_W'(DESC_SB_IN_ADDR):  desc_nxt.sb_in_addr = ram_rdata;
        WORD_SEL_W'(DESC_SB_OUT_ADDR): desc_nxt.sb_out_addr = ram_rdata;
        WORD_SEL_W'(DESC_OUT_ADDR):    desc_nxt.out_addr = ram_rdata;
        WORD_SEL_W'(DESC_TAG):         desc_nxt.tag = ram_rdata;
        default:                       desc_nxt = desc_r;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    desc_r <= desc_nxt;
  end

  assign o_desc = desc_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_port_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_host_wr && i_host_rd));

  a_issue_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fetch_issue |-> i_fetch_rd);

  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !capture_valid_r);
`endif

endmodule
