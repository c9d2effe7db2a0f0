// Age matrix: oldest requester of each request vector
//
// We keep one bit per pair of entries (i < j: entry i is older than entry j), so the
// matrix is N*(N-1)/2 flops. Row i holds the pairs of entry i with the younger indices, and
// an allocated entry becomes younger than every other entry. For each request vector an entry
// is the oldest when no requester with a higher index is older by its own row and no
// requester with a lower index is older by that requester's row.
module tmc_age_matrix #(
  parameter int N       = 64,
  parameter int NUM_REQ = 1
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      i_alloc_valid,
  input  logic [      N-1:0]        i_alloc_onehot,
  input  logic [NUM_REQ-1:0][N-1:0] i_req,
  output logic [NUM_REQ-1:0][N-1:0] o_oldest
);

  // bits j > i of row i
  function automatic logic [N-1:0] above(int i);
    logic [N-1:0] result;
    for (int j = 0; j < N; j++) begin
      result[j] = j > i;
    end
    return result;
  endfunction

  logic [      N-1:0]        older_r      [N];
  logic [      N-1:0]        alloc;
  logic [NUM_REQ-1:0][N-1:0] low_blocked;
  logic [NUM_REQ-1:0][N-1:0] high_blocked;

  assign alloc = i_alloc_valid ? i_alloc_onehot : '0;

  // The bits at and below the diagonal stay constant and are not flops.
  for (genvar i = 0; i < N; i++) begin : g_row
    localparam logic [N-1:0] ABOVE = above(i);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        older_r[i] <= ABOVE;
      end else if (alloc[i]) begin
        older_r[i] <= '0;
      end else begin
        older_r[i] <= (older_r[i] | alloc) & ABOVE;
      end
    end

    for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
      assign high_blocked[r][i] = |(i_req[r] & ~older_r[i] & ABOVE);
    end
  end

  // A lower requester j is older than entry i when bit i of its row is set.
  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      low_blocked[r] = '0;
      for (int j = 0; j < N; j++) begin
        low_blocked[r] |= i_req[r][j] ? older_r[j] : '0;
      end
    end
  end

  assign o_oldest = i_req & ~low_blocked & ~high_blocked;

`ifndef SYNTHESIS
  a_alloc_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) i_alloc_valid |-> $onehot(i_alloc_onehot))
  else $error("age matrix allocation is not one-hot");

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_check
    a_oldest_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      o_oldest[r]
    ) && ((|i_req[r]) == (|o_oldest[r])))
    else $error("age matrix result is not one oldest requester");
  end
`endif

endmodule
