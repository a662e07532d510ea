// One's-complement helper functions, included inside a module body.

// BYTE ROTATION
// Multiplies by 2^8 modulo 2^16-1, which moves a field at an odd byte offset onto word lanes.
function automatic [15:0] mst_csum_rot8(input [15:0] csum_word);
  begin
    mst_csum_rot8 = {csum_word[7:0], csum_word[15:8]};
  end
endfunction

// TWO-OPERAND EAC SUM
// Same cyclic Kogge-Stone network as mst_csum_add16, for use inside other expressions.
function automatic [15:0] mst_csum_eac16(input [15:0] csum_a, input [15:0] csum_b);
  reg [15:0] csum_gen;
  reg [15:0] csum_prop;
  reg [15:0] csum_gen_next;
  reg [15:0] csum_prop_next;
  integer csum_level;
  integer csum_bit;
  begin
    csum_gen  = csum_a & csum_b;
    csum_prop = csum_a ^ csum_b;
    for (csum_level = 0; csum_level < 4; csum_level = csum_level + 1) begin
      for (csum_bit = 0; csum_bit < 16; csum_bit = csum_bit + 1) begin
        csum_gen_next[csum_bit] = csum_gen[csum_bit] |
            (csum_prop[csum_bit] & csum_gen[(csum_bit-(1<<csum_level)+16)&15]);
        csum_prop_next[csum_bit] = csum_prop[csum_bit] &
            csum_prop[(csum_bit-(1<<csum_level)+16)&15];
      end
      csum_gen  = csum_gen_next;
      csum_prop = csum_prop_next;
    end
    mst_csum_eac16 = (csum_a ^ csum_b) ^ {csum_gen[14:0], csum_gen[15]};
  end
endfunction

// RFC 1624 UPDATE TERM
// Returns ~old + new, which added to a running sum replaces old by new.
function automatic [15:0] mst_csum_update(input [15:0] csum_old, input [15:0] csum_new);
  begin
    mst_csum_update = mst_csum_eac16(~csum_old, csum_new);
  end
endfunction
