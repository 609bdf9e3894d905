// CRC-16/CCITT update over one lane word, most significant bit first.

module zvj_crc16
  import zvj_pkg::*;
(
    input  logic [      15:0] i_crc,
    input  logic [WORD_W-1:0] i_word,
    output logic [      15:0] o_crc
);

  function automatic logic [15:0] crc_update(logic [15:0] crc, logic [WORD_W-1:0] word);
    logic [15:0] next;
    next = crc;
    for (int b = WORD_W - 1; b >= 0; b--) begin
      next = {next[14:0], 1'b0} ^ (CRC_POLY & {16{next[15] ^ word[b]}});
    end
    return next;
  endfunction

  assign o_crc = crc_update(i_crc, i_word);

  // ASSERTIONS
`ifndef SYNTHESIS
  // The check string "123456789" fills exactly three lane words.
  initial begin
    assert (crc_update(
        crc_update(crc_update(CRC_INIT, 24'h313233), 24'h343536), 24'h373839
    ) == 16'h29B1)
    else $fatal(1, "CRC-16/CCITT check value mismatch");
  end
`endif

endmodule
