[tasks]
n1
n2
n3
n4
n8
n9
n13

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
n1: read_slang -G N=1 --top pfh_rr_arb_formal pfh_rr_arb.sv pfh_rr_arb_formal.sv
n2: read_slang -G N=2 --top pfh_rr_arb_formal pfh_rr_arb.sv pfh_rr_arb_formal.sv
n3: read_slang -G N=3 --top pfh_rr_arb_formal pfh_rr_arb.sv pfh_rr_arb_formal.sv
n4: read_slang -G N=4 --top pfh_rr_arb_formal pfh_rr_arb.sv pfh_rr_arb_formal.sv
n8: read_slang -G N=8 --top pfh_rr_arb_formal pfh_rr_arb.sv pfh_rr_arb_formal.sv
n9: read_slang -G N=9 --top pfh_rr_arb_formal pfh_rr_arb.sv pfh_rr_arb_formal.sv
n13: read_slang -G N=13 --top pfh_rr_arb_formal pfh_rr_arb.sv pfh_rr_arb_formal.sv
prep -top pfh_rr_arb_formal

[files]
rtl/common/pfh_rr_arb.sv
dv/formal/pfh_rr_arb_formal.sv
