// Simulation model shared by the ASAP7 fakeregfile macros: 1R1W, read data registered on rclk
module fakeregfile_model #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 128
) (
  input  logic                     rclk,
  input  logic                     ren_in,
  input  logic [$clog2(DEPTH)-1:0] raddr_in,
  output logic [        WIDTH-1:0] rdata_out,
  input  logic                     wclk,
  input  logic                     wen_in,
  input  logic [$clog2(DEPTH)-1:0] waddr_in,
  input  logic [        WIDTH-1:0] wdata_in,
  input  logic [        WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The macro does not define a read of the address being written, so we return X for it.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem_r[raddr_in];
      end
    end
  end

endmodule
