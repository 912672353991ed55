// Keyed Feistel hash of a map key, or its inverse, for one table of the order-ID map.
//
// Every table has its own network over the 35-bit key, so the hash is a bijection and the bucket
// and tag of a stored entry give its key back when it is kicked. The forward direction runs the
// half-rounds in order and the inverse runs them backwards, with the same round functions.
module ame_map_hash
  import ame_pkg::*;
#(
    parameter int unsigned TableIndex = 0,
    parameter bit          Inverse    = 1'b0
) (
    input  logic [$bits(map_key_t)-1:0] key_i,
    output logic [$bits(map_key_t)-1:0] key_o
);

  localparam int unsigned NumTables = 3;
  localparam int unsigned KeyW = $bits(map_key_t);
  localparam int unsigned LeftW = 18;
  localparam int unsigned RightW = KeyW - LeftW;
  localparam int unsigned HalfRounds = 6;

  typedef logic [KeyW-1:0] key_t;

  // Round taps and keys
  localparam int unsigned RoundTap[NumTables][HalfRounds][4] = '{
      '{
          '{9, 13, 8, 1},
          '{16, 8, 11, 3},
          '{3, 15, 11, 0},
          '{10, 15, 1, 0},
          '{7, 10, 2, 5},
          '{10, 5, 2, 15}
      },
      '{
          '{11, 2, 9, 5},
          '{2, 4, 14, 15},
          '{8, 14, 16, 1},
          '{14, 12, 0, 8},
          '{14, 16, 5, 9},
          '{14, 3, 7, 11}
      },
      '{
          '{5, 14, 3, 7},
          '{9, 3, 7, 13},
          '{1, 13, 11, 14},
          '{0, 5, 3, 15},
          '{7, 16, 12, 14},
          '{6, 4, 14, 3}
      }
  };

  localparam logic [LeftW-1:0] RoundKey[NumTables][HalfRounds] = '{
      '{18'h1c500, 18'h1fc70, 18'h27167, 18'h111b4, 18'h3791d, 18'h06b29},
      '{18'h25c6e, 18'h165b8, 18'h00171, 18'h1e8bf, 18'h260ff, 18'h1c5a5},
      '{18'h16edb, 18'h178fb, 18'h1ade3, 18'h1af6c, 18'h2495d, 18'h0876e}
  };

  // Even half-rounds update the left half from the right one, odd ones the right from the left
  function automatic logic [LeftW-1:0] round_left(logic [2:0] round, logic [RightW-1:0] right);
    logic [LeftW-1:0] mix;
    for (int unsigned i = 0; i < LeftW; i++) begin
      mix[i] = (right[(i + RoundTap[TableIndex][round][0]) % RightW] &
                right[(i + RoundTap[TableIndex][round][1]) % RightW]) ^
          right[(i + RoundTap[TableIndex][round][2]) % RightW] ^
          right[(i + RoundTap[TableIndex][round][3]) % RightW] ^
          RoundKey[TableIndex][round][i];
    end
    return mix;
  endfunction

  function automatic logic [RightW-1:0] round_right(logic [2:0] round, logic [LeftW-1:0] left);
    logic [RightW-1:0] mix;
    for (int unsigned i = 0; i < RightW; i++) begin
      mix[i] = (left[(i + RoundTap[TableIndex][round][0]) % LeftW] &
                left[(i + RoundTap[TableIndex][round][1]) % LeftW]) ^
          left[(i + RoundTap[TableIndex][round][2]) % LeftW] ^
          left[(i + RoundTap[TableIndex][round][3]) % LeftW] ^
          RoundKey[TableIndex][round][i];
    end
    return mix;
  endfunction

  function automatic key_t key_hash(key_t key);
    logic [ LeftW-1:0] left;
    logic [RightW-1:0] right;
    {left, right} = key;
    for (int unsigned round = 0; round < HalfRounds; round++) begin
      if (round % 2 == 0) begin
        left = left ^ round_left(3'(round), right);
      end else begin
        right = right ^ round_right(3'(round), left);
      end
    end
    return {left, right};
  endfunction

  function automatic key_t key_unhash(key_t hash);
    logic [ LeftW-1:0] left;
    logic [RightW-1:0] right;
    {left, right} = hash;
    for (int round = HalfRounds - 1; round >= 0; round--) begin
      if (round % 2 == 0) begin
        left = left ^ round_left(3'(round), right);
      end else begin
        right = right ^ round_right(3'(round), left);
      end
    end
    return {left, right};
  endfunction

  if (Inverse) begin : g_inverse
    assign key_o = key_unhash(key_i);
  end else begin : g_forward
    assign key_o = key_hash(key_i);
  end

endmodule
