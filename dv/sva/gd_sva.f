dv/sva/gd_fifo_chk.sv
dv/sva/gd_stream_fe_chk.sv
dv/sva/gd_index_dec_chk.sv
dv/sva/gd_index_payload_chk.sv
dv/sva/gd_dict_store_chk.sv
dv/sva/gd_shift_seq_chk.sv
dv/sva/gd_capture_hs_chk.sv
dv/sva/gd_xmask_chk.sv
dv/sva/gd_bch_compactor_chk.sv
dv/sva/gd_diag_queue_chk.sv
dv/sva/gd_diag_decoder_chk.sv
dv/sva/gd_fail_log_chk.sv
dv/sva/gd_apb_regs_chk.sv
