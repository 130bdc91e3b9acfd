// ============================================================================
// spk_msix_err_rr.v : round-robin pick of one request
// ============================================================================

module spk_msix_err_rr #(
    parameter N = 8,
    parameter W = 3
) (
    input  wire [N-1:0] req,
    input  wire [W-1:0] last,
    output wire         found,
    output wire [W-1:0] index
);

  // --------------------------------------------------------------------------
  // Requests after the last pick
  // --------------------------------------------------------------------------
  reg [N-1:0] after;
  integer i;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      after[i] = req[i] && (i[W-1:0] > last);
    end
  end

  // --------------------------------------------------------------------------
  // Lowest set leaf, as a tree
  // --------------------------------------------------------------------------
  // Leaves 0 to N-1 hold the requests after the last pick and leaves N to 2N-1
  // all requests, so a request after the last pick wins. Node k of the heap
  // has children 2k and 2k+1, and the leaves are nodes 2N to 4N-1.
  localparam LEAF_N = 2 * N;

  wire [  2*LEAF_N-1:1] node_valid;
  wire [W*2*LEAF_N-1:W] node_index;

  genvar k;
  generate
    for (k = 0; k < LEAF_N; k = k + 1) begin : g_leaf
      localparam LEAF_NUMBER = k % N;
      localparam [W-1:0] LEAF_INDEX = LEAF_NUMBER[W-1:0];

      assign node_valid[LEAF_N+k] = (k < N) ? after[k%N] : req[k%N];
      assign node_index[(LEAF_N+k)*W+:W] = LEAF_INDEX;
    end
    for (k = 1; k < LEAF_N; k = k + 1) begin : g_node
      assign node_valid[k] = node_valid[2*k] || node_valid[2*k+1];
      assign node_index[k*W+:W] = node_valid[2*k] ? node_index[2*k*W+:W] : node_index[(2*k+1)*W+:W];
    end
  endgenerate

  assign found = node_valid[1];
  assign index = node_index[W+:W];

endmodule
