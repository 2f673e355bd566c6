[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top pfh_free_list_formal pfh_pkg.sv pfh_fifo.sv pfh_rr_arb.sv pfh_ram_1r1w.sv pfh_store_free_list.sv pfh_free_list_formal.sv
prep -top pfh_free_list_formal

[files]
rtl/pkg/pfh_pkg.sv
rtl/common/pfh_fifo.sv
rtl/common/pfh_rr_arb.sv
rtl/common/pfh_ram_1r1w.sv
rtl/store/pfh_store_free_list.sv
dv/formal/pfh_free_list_formal.sv
