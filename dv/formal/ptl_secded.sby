[tasks]
w13
w64

[options]
mode prove
timeout 120
depth 1

[engines]
smtbmc bitwuzla

[script]
w13: read_slang ptl_secded_enc.sv ptl_secded_dec.sv ptl_secded_prop.sv --top ptl_secded_prop -G DATA_W=13
w64: read_slang ptl_secded_enc.sv ptl_secded_dec.sv ptl_secded_prop.sv --top ptl_secded_prop -G DATA_W=64
prep -top ptl_secded_prop

[files]
../../rtl/common/ptl_secded_enc.sv
../../rtl/common/ptl_secded_dec.sv
ptl_secded_prop.sv
