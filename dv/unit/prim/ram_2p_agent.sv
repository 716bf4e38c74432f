// Random traffic and checks for one stn_ram_2p instance.
module ram_2p_agent #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned CYCLES = 20000,
    parameter bit BIT_MASK = 1'b0,  // random masks, otherwise whole words
    parameter bit INJECT = 1'b0  // this instance takes the +violate_2p= requests
) (
    input  logic        clk,
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [ADDR_WIDTH-1:0] addr_t;

  logic  wr;
  addr_t waddr;
  word_t wdata;
  word_t wmask;
  logic  rd;
  addr_t raddr;
  word_t rdata;

  stn_ram_2p #(
      .DEPTH   (DEPTH),
      .WIDTH   (WIDTH),
      .BIT_MASK(BIT_MASK)
  ) u_dut (
      .i_clk  (clk),
      .i_wr   (wr),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_wmask(wmask),
      .i_rd   (rd),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // MODEL
  // Bits never written are unknown, because the array starts random
  word_t       model_data        [DEPTH];
  word_t       model_known       [DEPTH];
  logic        pending_read;
  word_t       expected_data;
  word_t       expected_known;
  logic        have_last;
  word_t       last_rdata;
  int unsigned unwritten_reads;
  int unsigned unwritten_nonzero;

  function automatic word_t random_word();
    word_t value = '0;
    for (int unsigned b = 0; b < WIDTH; b += 32) begin
      value = (value << 32) | word_t'($urandom());
    end
    return value;
  endfunction

  function automatic word_t random_mask();
    if (!BIT_MASK) return '1;
    case ($urandom_range(
        0, 5
    ))
      0: return '0;
      1: return word_t'(1) << $urandom_range(0, WIDTH - 1);
      2, 3: return '1;
      default: return random_word();
    endcase
  endfunction

  function automatic addr_t random_addr(addr_t previous);
    case ($urandom_range(
        0, 9
    ))
      0: return '0;
      1: return addr_t'(DEPTH - 1);
      2, 3: return previous;
      4: return addr_t'((32'(previous) + 1) % DEPTH);
      default: return addr_t'($urandom_range(0, DEPTH - 1));
    endcase
  endfunction

  task automatic check_output();
    if (pending_read) begin
      if (((rdata ^ expected_data) & expected_known) != '0) begin
        failed++;
        $display("%m: read data %h, expected %h (known bits %h)", rdata, expected_data,
                 expected_known);
      end else begin
        passed++;
      end
      if (expected_known == '0) begin
        unwritten_reads++;
        if (rdata != '0) unwritten_nonzero++;
      end
      last_rdata = rdata;
      have_last  = 1'b1;
    end else if (have_last) begin
      if (rdata !== last_rdata) begin
        failed++;
        $display("%m: read data changed to %h without a read, held %h", rdata, last_rdata);
      end else begin
        passed++;
      end
    end
  endtask

  // Drive both ports for the coming clock edge and update the model
  task automatic drive(logic do_write, addr_t write_address, word_t data, word_t mask,
                       logic do_read, addr_t read_address);
    wr = do_write;
    waddr = write_address;
    wdata = data;
    wmask = mask;
    rd = do_read;
    raddr = read_address;
    pending_read = do_read;
    if (do_read) begin
      expected_data  = model_data[read_address];
      expected_known = model_known[read_address];
    end
    if (do_write) begin
      model_data[write_address]  = (model_data[write_address] & ~mask) | (data & mask);
      model_known[write_address] = model_known[write_address] | mask;
    end
  endtask

  task automatic cycle();
    @(negedge clk);
    check_output();
  endtask

  task automatic inject(string violation);
    cycle();
    $display("%m: injecting %s at %0t", violation, $time);
    case (violation)
      "collision": begin
        wr = 1'b1;
        waddr = addr_t'(DEPTH / 2);
        wmask = '1;
        rd = 1'b1;
        raddr = addr_t'(DEPTH / 2);
      end
      "waddr": begin
        wr = 1'b1;
        waddr = addr_t'(DEPTH);
        wmask = '1;
        rd = 1'b0;
      end
      "raddr": begin
        wr = 1'b0;
        rd = 1'b1;
        raddr = addr_t'(DEPTH);
      end
      "mask": begin
        wr = 1'b1;
        waddr = '0;
        wmask = '0;
        rd = 1'b0;
      end
      default: $fatal(1, "%m: unknown violation %s", violation);
    endcase
    pending_read = 1'b0;
    have_last = 1'b0;
    cycle();
    drive(1'b0, '0, '0, '0, 1'b0, '0);
  endtask

  initial begin
    string violation;
    addr_t write_address;
    addr_t read_address;
    logic  do_write;
    logic  do_read;

    done = 1'b0;
    passed = 0;
    failed = 0;
    pending_read = 1'b0;
    have_last = 1'b0;
    unwritten_reads = 0;
    unwritten_nonzero = 0;
    write_address = '0;
    read_address = '0;
    for (int unsigned a = 0; a < DEPTH; a++) begin
      model_known[a] = '0;
    end
    drive(1'b0, '0, '0, '0, 1'b0, '0);

    // Read the lower half while writing the upper half
    for (int unsigned a = 0; a < DEPTH / 2; a++) begin
      cycle();
      drive(1'b1, addr_t'(DEPTH - 1 - a), random_word(), '1, 1'b1, addr_t'(a));
    end

    // Fill the rest, reading each word in the cycle after its write
    for (int unsigned a = 0; a <= DEPTH / 2; a++) begin
      cycle();
      drive(a < DEPTH / 2, addr_t'(a), random_word(), '1, a > 0, addr_t'(a == 0 ? 0 : a - 1));
    end
    for (int unsigned a = 0; a < DEPTH; a++) begin
      cycle();
      drive(1'b0, '0, '0, '0, 1'b1, addr_t'(a));
    end

    // Random traffic on both ports, never one address on both in a cycle
    for (int unsigned n = 0; n < CYCLES; n++) begin
      if (INJECT && n == CYCLES / 2 && $value$plusargs("violate_2p=%s", violation)) begin
        inject(violation);
      end
      cycle();
      write_address = random_addr(write_address);
      read_address = $urandom_range(0, 3) == 0 ? write_address : random_addr(read_address);
      do_write = $urandom_range(0, 2) != 0;
      do_read = $urandom_range(0, 2) != 0;
      if (do_write && do_read && write_address == read_address) begin
        read_address = addr_t'((32'(read_address) + 1) % DEPTH);
      end
      drive(do_write, write_address, random_word(), random_mask(), do_read, read_address);
    end

    cycle();
    drive(1'b0, '0, '0, '0, 1'b0, '0);
    cycle();

    // Unwritten words must not all read as zero, or the random start is not in effect
    if (unwritten_reads >= 8 && unwritten_nonzero == 0) begin
      failed++;
      $display("%m: %0d reads of unwritten words all returned zero", unwritten_reads);
    end
    done = 1'b1;
  end

endmodule
