rtl/checkers/bth_handshake_chk.sv
rtl/checkers/bth_fifo_chk.sv
rtl/checkers/bth_rr_arb_chk.sv
rtl/checkers/bth_common_bind.sv
rtl/checkers/bth_slice_scan_chk.sv
rtl/checkers/bth_link_chk.sv
rtl/checkers/bth_link_issue_chk.sv
rtl/checkers/bth_link_aside_chk.sv
rtl/checkers/bth_link_track_chk.sv
rtl/checkers/bth_link_cmp_chk.sv
rtl/checkers/bth_xbar_lreq_chk.sv
rtl/checkers/bth_xbar_lreq_slice_chk.sv
rtl/checkers/bth_xbar_fill_chk.sv
rtl/checkers/bth_link_bind.sv
rtl/checkers/bth_inbound_chk.sv
rtl/checkers/bth_skid_chk.sv
rtl/checkers/bth_inbound_bind.sv
rtl/checkers/bth_scope_chk.sv
rtl/checkers/bth_slice_tag_chk.sv
rtl/checkers/bth_slice_tag_arb_chk.sv
rtl/checkers/bth_slice_mshr_chk.sv
rtl/checkers/bth_slice_join_chk.sv
rtl/checkers/bth_slice_data_chk.sv
rtl/checkers/bth_slice_atomic_chk.sv
rtl/checkers/bth_slice_retry_chk.sv
rtl/checkers/bth_slice_io_chk.sv
rtl/checkers/bth_port_chk.sv
rtl/checkers/bth_port_slots_chk.sv
rtl/checkers/bth_port_order_chk.sv
rtl/checkers/bth_port_bind.sv
rtl/checkers/bth_xbar_req_chk.sv
rtl/checkers/bth_xbar_rsp_chk.sv
rtl/checkers/bth_xbar_port_bind.sv
rtl/checkers/bth_ctrl_chk.sv
