// Random traffic and model for one single-port RAM

module common_ram_sp_agent #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 16
) (
    input  logic clk,
    input  logic start,
    input  int   cycles,
    output logic done,
    output int   errors,
    output int   reads_checked
);

  localparam int AW = $clog2(DEPTH);

  logic en;
  logic we;
  logic [AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  kgw_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit known[DEPTH];
  int written[$];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk;
    chunk = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (bit_index % 32 == 0) begin
        chunk = $urandom;
      end
      word[bit_index] = chunk[bit_index%32];
    end
    return word;
  endfunction

  // Pick a written address most of the time so that reads have something to check
  function automatic logic [AW-1:0] pick_address(bit for_read);
    if (for_read && written.size() != 0 && $urandom_range(99) < 80) begin
      return AW'(written[$urandom_range(written.size()-1)]);
    end
    return AW'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    bit read_pending;
    bit expect_known;
    logic [WIDTH-1:0] expected;
    int expected_addr;

    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    read_pending = 1'b0;
    expect_known = 1'b0;
    expected = '0;
    expected_addr = 0;

    wait (start);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      #1;

      // Drive the next access
      en = $urandom_range(99) < 85;
      we = $urandom_range(99) < 40;
      addr = pick_address(!we);
      wdata = random_word();
      #1;

      // Check the read issued last clock while the next access is on the ports
      if (read_pending && expect_known) begin
        reads_checked++;
        if (rdata !== expected) begin
          errors++;
          if (errors <= 5) begin
            $display("ERROR: ram_sp %0dx%0d read of %0d gave %h, expected %h", DEPTH, WIDTH,
                     expected_addr, rdata, expected);
          end
        end
      end

      // Record what this access leaves for the next check
      read_pending = en && !we;
      expect_known = known[addr];
      expected = model[addr];
      expected_addr = int'(addr);
      if (en && we) begin
        model[addr] = wdata;
        if (!known[addr]) begin
          written.push_back(int'(addr));
        end
        known[addr] = 1'b1;
      end
    end

    @(posedge clk);
    #1;
    en   = 1'b0;
    done = 1'b1;
  end

endmodule
