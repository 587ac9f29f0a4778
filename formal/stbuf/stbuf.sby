# prove: drain order and content (check bits included), forwarding from the youngest match, and no
# entry lost or made up, against a reference buffer, unbounded. reach: a
# committed entry drains after a kill, and the youngest of several matches
# forwards, within 16 cycles.
[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 16

[engines]
prove: abc pdr
reach: smtbmc boolector

[script]
read -formal dkd_stbuf.v dkd_stbuf_prove.sv
prep -top dkd_stbuf_prove

[files]
../../rtl/include/dkd_defs.vh
../../rtl/include/dkd_seq.vh
../../rtl/lsu/dkd_stbuf.v
dkd_stbuf_prove.sv
