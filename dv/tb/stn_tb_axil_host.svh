// AXI4-LITE HOST
class stn_tb_axil_host;
  localparam int RESP_OKAY = 0;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_ABORT = -1;  // reset arrived before the response

  virtual stn_tb_axil_if vif;
  stn_rng                rng;
  int                    max_delay = 3;
  bit                    hold_rready;  // keeps RREADY low, with the same draws
  semaphore              write_lock;
  semaphore              read_lock;

  function new(virtual stn_tb_axil_if vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed);
    write_lock = new(1);
    read_lock = new(1);
  endfunction

  function int delay();
    return int'(rng.next32() % 32'(max_delay + 1));
  endfunction

  function bit chance(int percent);
    return int'(rng.next32() % 100) < percent;
  endfunction

  task drive_idle();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 1'b0;
  endtask

  // WRITE
  // The address and data phases start after their own delays, random unless given. A delay
  // of zero presents the phase in the cycle the task is called.
  task write(bit [11:0] addr, bit [31:0] data, output int resp, input bit [3:0] strb = 4'hF,
             input int aw_delay = -1, input int w_delay = -1);
    int  aw_wait = aw_delay < 0 ? delay() : aw_delay;
    int  w_wait = w_delay < 0 ? delay() : w_delay;
    bit  aw_done = 1'b0;
    bit  w_done = 1'b0;
    write_lock.get();
    vif.awaddr <= addr;
    vif.awprot <= 3'(rng.next32());
    vif.wdata  <= data;
    vif.wstrb  <= strb;
    vif.awvalid <= aw_wait == 0;
    vif.wvalid <= w_wait == 0;
    vif.bready <= chance(50);
    resp = RESP_ABORT;
    forever begin
      @(posedge vif.i_clk);
      if (!vif.rst_n) break;
      if (vif.bvalid && vif.bready) begin
        resp = int'(vif.bresp);
        break;
      end
      if (vif.awvalid && vif.awready) aw_done = 1'b1;
      if (vif.wvalid && vif.wready) w_done = 1'b1;
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      vif.awvalid <= !aw_done && aw_wait == 0;
      vif.wvalid  <= !w_done && w_wait == 0;
      vif.bready  <= chance(60);
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    write_lock.put();
  endtask

  // Address phase only, so a reset can fall between AW and W
  task write_address_only(bit [11:0] addr);
    write_lock.get();
    vif.awaddr <= addr;
    vif.awvalid <= 1'b1;
    forever begin
      @(posedge vif.i_clk);
      if (!vif.rst_n || (vif.awvalid && vif.awready)) break;
    end
    vif.awvalid <= 1'b0;
    write_lock.put();
  endtask

  // READ
  task read(bit [11:0] addr, output bit [31:0] data, output int resp);
    int ar_wait = delay();
    bit ar_done = 1'b0;
    read_lock.get();
    if (ar_wait > 0) stn_tb_cover::hit("bp_axil_ar");
    vif.araddr <= addr;
    vif.arprot <= 3'(rng.next32());
    vif.arvalid <= ar_wait == 0;
    vif.rready <= chance(50) && !hold_rready;
    resp = RESP_ABORT;
    data = '0;
    forever begin
      @(posedge vif.i_clk);
      if (!vif.rst_n) break;
      if (vif.rvalid && vif.rready) begin
        resp = int'(vif.rresp);
        data = vif.rdata;
        break;
      end
      if (vif.arvalid && vif.arready) ar_done = 1'b1;
      if (ar_wait > 0) ar_wait--;
      vif.arvalid <= !ar_done && ar_wait == 0;
      vif.rready  <= chance(60) && !hold_rready;
    end
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    read_lock.put();
  endtask

  // CHECKED ACCESSES
  task write_expect(bit [11:0] addr, bit [31:0] data, int expected, input string what = "",
                    input bit [3:0] strb = 4'hF);
    int resp;
    write(addr, data, resp, strb);
    if (resp != expected) begin
      stn_tb_report::fail(-1, $sformatf("BRESP of write 0x%08h to 0x%03h %s", data, addr, what),
                          $sformatf("%0d", expected), $sformatf("%0d", resp));
    end
  endtask

  task write_ok(bit [11:0] addr, bit [31:0] data);
    write_expect(addr, data, RESP_OKAY);
  endtask

  task read_ok(bit [11:0] addr, output bit [31:0] data);
    int resp;
    read(addr, data, resp);
    if (resp != RESP_OKAY) begin
      stn_tb_report::fail(-1, $sformatf("RRESP of read 0x%03h", addr), "0", $sformatf("%0d", resp));
    end
  endtask

  task read_expect(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] data;
    read_ok(addr, data);
    if ((data & mask) != (expected & mask)) begin
      stn_tb_report::fail(-1, what, $sformatf("0x%08h", expected & mask),
                          $sformatf("0x%08h", data & mask));
    end
  endtask
endclass
