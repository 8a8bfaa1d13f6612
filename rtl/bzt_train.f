-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_queued_bank.sv
rtl/bzt_reg_slice.sv
rtl/bzt_quota.sv
rtl/bzt_fp_add.sv
rtl/bzt_gradacc.sv
rtl/bzt_apb_port.sv
rtl/bzt_csr_tenants.sv
rtl/bzt_csr_events.sv
rtl/bzt_csr.sv
rtl/bzt_keyhash.sv
rtl/bzt_axim_queue.sv
rtl/bzt_axim.sv
rtl/bzt_sketch_bank.sv
rtl/bzt_sketch.sv
rtl/bzt_ingress_payload.sv
rtl/bzt_ingress.sv
rtl/bzt_egress_order.sv
rtl/bzt_egress_fifo.sv
rtl/bzt_egress.sv
rtl/bzt_secded_enc.sv
rtl/bzt_secded_dec.sv
rtl/bzt_dataarr_fifo.sv
rtl/bzt_dataarr_bank.sv
rtl/bzt_dataarr_egress.sv
rtl/bzt_dataarr.sv
rtl/bzt_tagpipe_victim.sv
rtl/bzt_tagpipe.sv
rtl/bzt_mshr_rr.sv
rtl/bzt_mshr_buffer.sv
rtl/bzt_mshr_replay.sv
rtl/bzt_mshr_fill.sv
rtl/bzt_mshr.sv
rtl/bzt_wbuf_track.sv
rtl/bzt_wbuf_poison.sv
rtl/bzt_wbuf.sv
rtl/bzt_maint.sv
rtl/bzt_boundary.sv
rtl/bzt_core.sv
rtl/bzt_train_top.sv
