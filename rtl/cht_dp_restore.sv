module cht_dp_restore
  import cht_pkg::*;
(
    input  salt_t      [1:0][R-1:0] i_salt,
    /* verilator lint_off UNUSEDSIGNAL */
    // the bank is a single value when R is 1, and the owner plays no part in the address
    input  bank_t                   i_bank,
    input  tag_entry_t              i_victim,
    /* verilator lint_on UNUSEDSIGNAL */
    input  index_t                  i_set,
    output line_addr_t              o_line
);

  salt_t  salt;
  index_t hash;

  // salts of the victim's own epoch and bank
  always_comb begin
    salt = i_salt[i_victim.epoch][0];
    for (int i = 1; i < R; i++) begin
      if (i_bank == bank_t'(i)) begin
        salt = i_salt[i_victim.epoch][i];
      end
    end
  end

  cht_hash u_hash (
      .i_tag (i_victim.tag),
      .i_ks  (salt.ks),
      .o_hash(hash)
  );

  assign o_line = {i_victim.tag, i_set ^ salt.salt_right ^ hash};

endmodule
