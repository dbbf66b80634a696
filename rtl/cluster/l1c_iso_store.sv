// Weighted rho store

module l1c_iso_store
  import l1c_pkg::*;
#(
    parameter  int unsigned IndexBits     = 2,
    localparam int unsigned WeightedWidth = RhoWidth + 4
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
           l1c_rho_if.sink                                      rho,
    input  serial_t                                             read_serial_i,
    output logic           [CoreColumns-1:0][WeightedWidth-1:0] weighted_o,
    output logic                                                read_hit_o
);

  localparam int unsigned Depth = 1 << IndexBits;
  localparam int unsigned Reach = 2;
  localparam int unsigned OuterWeight = 5;
  localparam int unsigned InnerWeight = 2;
  localparam int unsigned OuterWidth = RhoWidth + 1;
  localparam int unsigned InnerWidth = RhoWidth + 2;

  logic [CoreColumns-1:0][2*Reach:0][RhoWidth-1:0] window;
  logic [CoreColumns-1:0][OuterWidth-1:0] outer_q;
  logic [CoreColumns-1:0][InnerWidth-1:0] inner_q;
  logic pair_valid_q;
  serial_t pair_serial_q;
  logic [IndexBits-1:0] write_index;

  logic [Depth-1:0] entry_valid_q;
  serial_t [Depth-1:0] entry_serial_q;
  logic [Depth-1:0][CoreColumns-1:0][WeightedWidth-1:0] entry_q;
  logic [IndexBits-1:0] read_index;

  // Gather the five chip columns around each core column, zero past the grid
  always_comb begin
    int column;
    for (int core = 0; core < CoreColumns; core++) begin
      for (int offset = 0; offset <= 2 * Reach; offset++) begin
        column = core + CoreColumnFirst + offset - Reach;
        window[core][offset] = '0;
        if (column >= 0 && column < Columns) begin
          window[core][offset] = rho.rho[column];
        end
      end
    end
  end

  // Add the outer and the inner columns
  always_ff @(posedge clk_i) begin
    if (rho.valid) begin
      for (int core = 0; core < CoreColumns; core++) begin
        outer_q[core] <= OuterWidth'(window[core][0]) + OuterWidth'(window[core][2*Reach]);
        inner_q[core] <= InnerWidth'(window[core][1]) + InnerWidth'(window[core][2]) +
            InnerWidth'(window[core][3]);
      end
      pair_serial_q <= rho.serial;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= rho.valid;
    end
  end

  // Weight the sums and store them by serial
  assign write_index = pair_serial_q[IndexBits-1:0];

  always_ff @(posedge clk_i) begin
    if (pair_valid_q) begin
      for (int core = 0; core < CoreColumns; core++) begin
        entry_q[write_index][core] <= WeightedWidth'(outer_q[core]) * WeightedWidth'(OuterWeight) +
            WeightedWidth'(inner_q[core]) * WeightedWidth'(InnerWeight);
      end
      entry_serial_q[write_index] <= pair_serial_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else if (pair_valid_q) begin
      entry_valid_q[write_index] <= 1'b1;
    end
  end

  // Read with the crossing's own serial, a miss reads as zero rho
  assign read_index = read_serial_i[IndexBits-1:0];
  assign read_hit_o = entry_valid_q[read_index] && entry_serial_q[read_index] == read_serial_i;
  assign weighted_o = read_hit_o ? entry_q[read_index] : '0;

endmodule
