// Registered request toward one consumer, filled by a round-robin pick
//
// Every cycle in which the slot is empty or its request is taken, the slot
// loads the payload of one tracker that wants the consumer and reports that
// tracker on load, so it stops asking. The payload stays stable until ready.

module nb_trk_slot
  import nb_pkg::*;
#(
    parameter int unsigned N = 8,
    parameter int unsigned W = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic    [N-1:0]        want,
    input  logic    [N-1:0][W-1:0] payload,
    input  logic                   ready,
    output logic                   valid,
    output nb_trk_t                id,
    output logic    [W-1:0]        data,
    output logic    [N-1:0]        load
);

  localparam int unsigned IndexW = $clog2(N);

  logic            free;
  logic    [N-1:0] grant;
  logic            any;
  logic    [W-1:0] data_d;
  nb_trk_t         id_d;
  nb_trk_t         index;

  assign free = !valid || ready;

  nb_trk_rr_pick #(
      .N(N)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (want),
      .advance(free),
      .grant  (grant),
      .any    (any)
  );

  assign load = free ? grant : '0;

  // The winner's index selects its payload
  always_comb begin
    logic [N-1:0] column;
    for (int b = 0; b < NB_TRK_W; b++) begin
      for (int i = 0; i < N; i++) column[i] = grant[i] && ((i >> b) & 1) == 1;
      index[b] = |column;
    end
  end

  assign data_d = payload[index[IndexW-1:0]];
  assign id_d   = index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= 1'b0;
      id    <= '0;
      data  <= '0;
    end else if (free) begin
      valid <= any;
      if (any) begin
        id   <= id_d;
        data <= data_d;
      end
    end
  end

endmodule
