module cht_hash
  import cht_pkg::*;
(
    input  tag_t       i_tag,
    input  keystream_t i_ks,
    output index_t     o_hash
);

  // and level, one term per tag bit and output bit
  logic [INDEX_BITS-1:0][TAG_BITS-1:0] term;

  for (genvar b = 0; b < INDEX_BITS; b++) begin : g_bit
    for (genvar j = 0; j < TAG_BITS; j++) begin : g_term
      assign term[b][j] = i_tag[j] & i_ks[j-b+INDEX_BITS-1];
    end

    // xor tree
    assign o_hash[b] = ^term[b];
  end

endmodule
