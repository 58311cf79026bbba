[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 6

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . bn_rr_arb.v bn_alloc.v bn_alloc_formal.sv --top bn_alloc_formal
prep -top bn_alloc_formal
setundef -anyseq

[files]
../rtl/include/bn_defs.vh
../rtl/common/bn_rr_arb.v
../rtl/router/bn_alloc.v
bn_alloc_formal.sv
