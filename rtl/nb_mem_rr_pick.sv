// Round-robin pick: the first request at or above the pointer, else the first one

module nb_mem_rr_pick #(
    parameter int unsigned N = 8,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] request,
    input  logic [IDX_W-1:0] pointer,
    output logic             grant_valid,
    output logic [IDX_W-1:0] grant_index
);

  logic [N-1:0] upper_request;
  logic [N-1:0] upper_first;
  logic [N-1:0] any_first;
  logic [N-1:0] grant_onehot;
  logic         upper_seen;
  logic         any_seen;

  // Requests at or above the pointer
  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper_request[i] = request[i] && (IDX_W'(i) >= pointer);
    end
  end

  // First set bit of each vector
  always_comb begin
    upper_seen = 1'b0;
    any_seen   = 1'b0;
    for (int i = 0; i < N; i++) begin
      upper_first[i] = upper_request[i] && !upper_seen;
      any_first[i]   = request[i] && !any_seen;
      upper_seen     = upper_seen || upper_request[i];
      any_seen       = any_seen || request[i];
    end
  end

  assign grant_onehot = upper_seen ? upper_first : any_first;
  assign grant_valid  = any_seen;

  // Encode
  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      grant_index |= grant_onehot[i] ? IDX_W'(i) : '0;
    end
  end

endmodule
