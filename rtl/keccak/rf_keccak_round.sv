module rf_keccak_round (
    input logic [rf_pkg::RF_KECCAK_W-1:0] state_in,
    input logic [4:0] round,
    output logic [rf_pkg::RF_KECCAK_W-1:0] state_out
);

  localparam int unsigned LANE_W = 64;
  localparam int unsigned ROUNDS = 24;

  typedef logic [LANE_W-1:0] lane_t;

  // rho offsets indexed by x + 5y
  localparam int unsigned RHO[25] = '{
      0,
      1,
      62,
      28,
      27,
      36,
      44,
      6,
      55,
      20,
      3,
      10,
      43,
      25,
      39,
      41,
      45,
      15,
      21,
      8,
      18,
      2,
      61,
      56,
      14
  };

  localparam lane_t IOTA[ROUNDS] = '{
      64'h0000_0000_0000_0001,
      64'h0000_0000_0000_8082,
      64'h8000_0000_0000_808A,
      64'h8000_0000_8000_8000,
      64'h0000_0000_0000_808B,
      64'h0000_0000_8000_0001,
      64'h8000_0000_8000_8081,
      64'h8000_0000_0000_8009,
      64'h0000_0000_0000_008A,
      64'h0000_0000_0000_0088,
      64'h0000_0000_8000_8009,
      64'h0000_0000_8000_000A,
      64'h0000_0000_8000_808B,
      64'h8000_0000_0000_008B,
      64'h8000_0000_0000_8089,
      64'h8000_0000_0000_8003,
      64'h8000_0000_0000_8002,
      64'h8000_0000_0000_0080,
      64'h0000_0000_0000_800A,
      64'h8000_0000_8000_000A,
      64'h8000_0000_8000_8081,
      64'h8000_0000_0000_8080,
      64'h0000_0000_8000_0001,
      64'h8000_0000_8000_8008
  };

  function automatic lane_t rotl(lane_t value, int unsigned amount);
    if (amount == 0) return value;
    return (value << amount) | (value >> (LANE_W - amount));
  endfunction

  lane_t lanes[25];
  lane_t parity[5];
  lane_t mixed[25];
  lane_t moved[25];
  lane_t chi[25];
  lane_t round_constant;

  assign round_constant = (32'(round) < ROUNDS) ? IOTA[round] : '0;

  always_comb begin
    for (int i = 0; i < 25; i++) lanes[i] = state_in[LANE_W*i+:LANE_W];

    // theta
    for (int x = 0; x < 5; x++) begin
      parity[x] = lanes[x] ^ lanes[x+5] ^ lanes[x+10] ^ lanes[x+15] ^ lanes[x+20];
    end
    for (int x = 0; x < 5; x++) begin
      for (int y = 0; y < 5; y++) begin
        mixed[x+5*y] = lanes[x+5*y] ^ parity[(x+4)%5] ^ rotl(parity[(x+1)%5], 1);
      end
    end

    // rho and pi
    for (int x = 0; x < 5; x++) begin
      for (int y = 0; y < 5; y++) begin
        moved[y+5*((2*x+3*y)%5)] = rotl(mixed[x+5*y], RHO[x+5*y]);
      end
    end

    // chi and iota
    for (int x = 0; x < 5; x++) begin
      for (int y = 0; y < 5; y++) begin
        chi[x+5*y] = moved[x+5*y] ^ (~moved[(x+1)%5+5*y] & moved[(x+2)%5+5*y]);
      end
    end
    chi[0] = chi[0] ^ round_constant;

    for (int i = 0; i < 25; i++) state_out[LANE_W*i+:LANE_W] = chi[i];
  end

endmodule
