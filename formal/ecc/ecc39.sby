# prove: the (39,32) decoder against its encoder for every data word, with no
# error, every single-bit error and every double-bit error of the codeword at
# free positions, and the encoder's check bits against the H-matrix rule. The
# design has no state, so k-induction at depth 1 covers every input. reach: a
# corrected check-bit error and a detected double error across data and check
# bits.
[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 1

[engines]
smtbmc bitwuzla

[script]
prove: read -formal dkd_ecc39_enc.v dkd_ecc39_dec.v dkd_ecc39_prove.sv
reach: read -formal -DDKD_ECC_REACH dkd_ecc39_enc.v dkd_ecc39_dec.v dkd_ecc39_prove.sv
prep -top dkd_ecc39_prove

[files]
../../rtl/include/dkd_ecc_hsiao.vh
../../rtl/common/dkd_ecc39_enc.v
../../rtl/common/dkd_ecc39_dec.v
dkd_ecc39_prove.sv
