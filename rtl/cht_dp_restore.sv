module cht_dp_restore
  import cht_pkg::*;
(
    input logic i_clk,

    // a decision that writes its victim back
    input logic i_load,

    // salts by epoch value and bank
    input salt_t [1:0][R-1:0] i_salt,

    // victim of the decision being made
    /* verilator lint_off UNUSEDSIGNAL */
    // the bank is a single value when R is 1, and the owner plays no part in the address
    input bank_t      i_bank,
    input tag_entry_t i_victim,
    /* verilator lint_on UNUSEDSIGNAL */
    input index_t     i_set,

    // victim line of the registered decision
    output line_addr_t o_line
);

  salt_t  salt;
  salt_t  salt_r;
  tag_t   tag_r;
  index_t set_r;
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

  // Copies of the decision register's fields, with the salt chosen ahead, so the hash starts
  // from registers of this unit. The salts change only while the tag pipeline is idle.
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      salt_r <= salt;
      tag_r  <= i_victim.tag;
      set_r  <= i_set;
    end
  end

  cht_hash u_hash (
      .i_tag (tag_r),
      .i_ks  (salt_r.ks),
      .o_hash(hash)
  );

  assign o_line = {tag_r, set_r ^ salt_r.salt_right ^ hash};

endmodule
