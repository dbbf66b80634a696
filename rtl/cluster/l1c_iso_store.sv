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
    input  logic                                                read_i,
    input  serial_t                                             read_serial_i,
    output logic           [CoreColumns-1:0][WeightedWidth-1:0] weighted_o
);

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

  logic [CoreColumns-1:0][WeightedWidth-1:0] write_weighted;
  logic [CoreColumns-1:0][WeightedWidth-1:0] read_weighted;
  logic read_hit;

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
  always_comb begin
    for (int core = 0; core < CoreColumns; core++) begin
      write_weighted[core] = WeightedWidth'(outer_q[core]) * WeightedWidth'(OuterWeight) +
          WeightedWidth'(inner_q[core]) * WeightedWidth'(InnerWeight);
    end
  end

  l1c_serial_store #(
      .IndexBits(IndexBits),
      .Width    ($bits(write_weighted))
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (pair_valid_q),
      .write_serial_i(pair_serial_q),
      .write_data_i  (write_weighted),
      .read_i        (read_i),
      .read_serial_i (read_serial_i),
      .read_data_o   (read_weighted),
      .read_hit_o    (read_hit)
  );

  // A miss reads as zero rho
  assign weighted_o = read_hit ? read_weighted : '0;

endmodule
