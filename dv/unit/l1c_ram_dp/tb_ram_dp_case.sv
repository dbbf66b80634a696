// One RAM wrapper under random traffic

module tb_ram_dp_case #(
    parameter int unsigned Depth       = 32,
    parameter int unsigned Width       = 64,
    parameter int unsigned ReadLatency = 0,
    parameter bit          ForceMacros = 1'b0,
    parameter int unsigned Stream      = 0
) (
    input  logic        clk_i,
    input  logic        run_i,
    output int unsigned checks_o,
    output int unsigned collisions_o,
    output int unsigned errors_o,
    output logic        macros_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned ReportErrors = 10;

  typedef logic [Width-1:0] word_t;
  typedef logic [AddrWidth-1:0] addr_t;

  logic  write = 1'b0;
  addr_t write_addr = '0;
  word_t write_data = '0;
  logic  read = 1'b0;
  addr_t read_addr = '0;
  word_t read_data;
  addr_t next_write_addr;

  // Reference contents and the word expected after a registered read
  word_t model[Depth];
  bit    written[Depth];
  logic  expect_valid = 1'b0;
  addr_t expect_addr = '0;
  word_t expect_word = '0;

  int unsigned checks = 0;
  int unsigned collisions = 0;
  int unsigned errors = 0;

  assign checks_o = checks;
  assign collisions_o = collisions;
  assign errors_o = errors;
  assign macros_o = dut.UseMacros;

  l1c_ram_dp #(
      .Depth      (Depth),
      .Width      (Width),
      .ReadLatency(ReadLatency),
      .ForceMacros(ForceMacros)
  ) dut (
      .clk_i       (clk_i),
      .write_i     (write),
      .write_addr_i(write_addr),
      .write_data_i(write_data),
      .read_i      (read),
      .read_addr_i (read_addr),
      .read_data_o (read_data)
  );

  // Random stream of this case
  // Every case draws from a stream of its own, seeded from the seed plusarg and the case index.
  // Under this simulator $urandom feeds every case from one generator, in an order within the
  // edge that can change with the build.
  longint unsigned random_state;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = {32'(seed), 32'(Stream)};
  end

  // Step the stream
  function automatic int unsigned next_random();
    longint unsigned state;
    int unsigned value;
    state = random_state;
    value = l1c_tb_random_pkg::next_random(state);
    random_state = state;
    return value;
  endfunction

  function automatic int unsigned random_range(int unsigned high, int unsigned low = 0);
    return low + next_random() % (high - low + 1);
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int unsigned position = 0; position < Width; position++) begin
      word[position] = 1'(next_random());
    end
    return word;
  endfunction

  function automatic addr_t random_addr();
    return addr_t'(random_range(Depth - 1, 0));
  endfunction

  task automatic compare(addr_t addr, word_t expected);
    checks++;
    if (read_data !== expected) begin
      errors++;
      if (errors <= ReportErrors) begin
        $display("[%0t] %0d x %0d latency %0d: address %0d read %h, expected %h", $time, Depth,
                 Width, ReadLatency, addr, read_data, expected);
      end
    end
  endtask

  always @(posedge clk_i) begin
    if (run_i) begin
      // Check the read of this cycle or of the last one
      if (ReadLatency == 0 && read && written[read_addr]) begin
        compare(read_addr, model[read_addr]);
      end
      if (ReadLatency == 1 && expect_valid) begin
        compare(expect_addr, expect_word);
      end

      // Expect the old word when the same address is written at this edge
      if (read && write && read_addr == write_addr && written[read_addr]) begin
        collisions++;
      end
      expect_valid <= read && written[read_addr];
      expect_addr  <= read_addr;
      expect_word  <= model[read_addr];

      // Follow the write
      if (write) begin
        model[write_addr]   <= write_data;
        written[write_addr] <= 1'b1;
      end

      // Drive the next cycle, with one read in eight aimed at the write address
      next_write_addr = random_addr();
      write      <= random_range(1, 0) == 1;
      write_addr <= next_write_addr;
      write_data <= random_word();
      read       <= random_range(3, 0) != 0;
      read_addr  <= (random_range(7, 0) == 0) ? next_write_addr : random_addr();
    end
  end

endmodule
