[tasks]
order
progress

[options]
order: mode prove
order: depth 2
progress: mode prove
timeout 600

[engines]
order: smtbmc bitwuzla
progress: abc pdr

[script]
order: read_slang -G CHECK_PROGRESS=0 --top pfh_record_seq_formal pfh_pkg.sv pfh_res_if.sv pfh_ins_if.sv pfh_cnt_if.sv pfh_cfg_if.sv pfh_flush_if.sv pfh_fifo.sv pfh_rr_arb.sv pfh_skid.sv pfh_record_seq.sv pfh_record_seq_formal.sv
progress: read_slang -G CHECK_ORDER=0 --top pfh_record_seq_formal pfh_pkg.sv pfh_res_if.sv pfh_ins_if.sv pfh_cnt_if.sv pfh_cfg_if.sv pfh_flush_if.sv pfh_fifo.sv pfh_rr_arb.sv pfh_skid.sv pfh_record_seq.sv pfh_record_seq_formal.sv
prep -top pfh_record_seq_formal
# Map the queues to flops and split them, so the record fields that no property reads are dropped
flatten
memory_map
opt -full
splitcells
opt_clean -purge

[files]
rtl/pkg/pfh_pkg.sv
rtl/if/pfh_res_if.sv
rtl/if/pfh_ins_if.sv
rtl/if/pfh_cnt_if.sv
rtl/if/pfh_cfg_if.sv
rtl/if/pfh_flush_if.sv
rtl/common/pfh_fifo.sv
rtl/common/pfh_rr_arb.sv
rtl/common/pfh_skid.sv
rtl/out/pfh_record_seq.sv
dv/formal/pfh_record_seq_formal.sv
