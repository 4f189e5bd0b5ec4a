// AES S-box and inverse S-box sharing one inversion in GF((2^4)^2).
// The byte is mapped into the tower field (y^2 + y + 0xA over GF(2^4) with z^4 + z + 1),
// inverted there and mapped back. The affine step of each direction is folded into its
// own basis change, so the direction only selects between two matrices on each side.
module sme_aes_sbox (
    input  logic       decrypt,
    input  logic [7:0] in_byte,
    output logic [7:0] out_byte
);

  // Basis changes, row i lists the input bits of output bit i
  localparam logic [7:0][7:0] ENC_IN = {
    8'b10100000,
    8'b01110010,
    8'b10101100,
    8'b11011100,
    8'b11001010,
    8'b11000010,
    8'b00101100,
    8'b00100001
  };
  localparam logic [7:0][7:0] DEC_IN = {
    8'b11000110,
    8'b10111110,
    8'b01110001,
    8'b10000110,
    8'b00010111,
    8'b00110010,
    8'b00100011,
    8'b00110000
  };
  localparam logic [7:0][7:0] ENC_OUT = {
    8'b00011110,
    8'b10010000,
    8'b10110110,
    8'b10110111,
    8'b01010001,
    8'b00001011,
    8'b00000101,
    8'b10110001
  };
  localparam logic [7:0][7:0] DEC_OUT = {
    8'b00100010,
    8'b01010110,
    8'b10100010,
    8'b11000100,
    8'b00001100,
    8'b10101100,
    8'b01110000,
    8'b10100011
  };
  localparam logic [7:0] DEC_IN_CONST = 8'h33;
  localparam logic [7:0] ENC_OUT_CONST = 8'h63;
  localparam logic [3:0] LAMBDA = 4'hA;

  function automatic logic [7:0] map8(input logic [7:0][7:0] rows, input logic [7:0] value);
    logic [7:0] result;
    for (int i = 0; i < 8; i++) begin
      result[i] = ^(rows[i] & value);
    end
    return result;
  endfunction

  // GF(2^4) product modulo z^4 + z + 1
  function automatic logic [3:0] mul4(input logic [3:0] a, input logic [3:0] b);
    logic [6:0] product;
    product = '0;
    for (int i = 0; i < 4; i++) begin
      if (b[i]) product = product ^ (7'(a) << i);
    end
    return product[3:0] ^ {product[6:4], 1'b0} ^ {1'b0, product[6:4]};
  endfunction

  // The items assign a variable and return once at the end, because Verilator drops the
  // line coverage counters of case items that return
  function automatic logic [3:0] inv4(input logic [3:0] a);
    logic [3:0] inverse;
    case (a)
      4'h0: inverse = 4'h0;
      4'h1: inverse = 4'h1;
      4'h2: inverse = 4'h9;
      4'h3: inverse = 4'he;
      4'h4: inverse = 4'hd;
      4'h5: inverse = 4'hb;
      4'h6: inverse = 4'h7;
      4'h7: inverse = 4'h6;
      4'h8: inverse = 4'hf;
      4'h9: inverse = 4'h2;
      4'ha: inverse = 4'hc;
      4'hb: inverse = 4'h5;
      4'hc: inverse = 4'ha;
      4'hd: inverse = 4'h4;
      4'he: inverse = 4'h3;
      default: inverse = 4'h8;
    endcase
    return inverse;
  endfunction

  logic [7:0] tower_in;
  logic [3:0] high;
  logic [3:0] low;
  logic [3:0] norm;
  logic [3:0] norm_inv;
  logic [7:0] tower_out;

  assign tower_in = decrypt ? (map8(DEC_IN, in_byte) ^ DEC_IN_CONST) : map8(ENC_IN, in_byte);
  assign high = tower_in[7:4];
  assign low = tower_in[3:0];

  // Inversion in GF((2^4)^2)
  assign norm = mul4(LAMBDA, mul4(high, high)) ^ mul4(high, low) ^ mul4(low, low);
  assign norm_inv = inv4(norm);
  assign tower_out = {mul4(high, norm_inv), mul4(high ^ low, norm_inv)};

  assign out_byte = decrypt ? map8(DEC_OUT, tower_out) : (map8(ENC_OUT, tower_out) ^ ENC_OUT_CONST);

endmodule
