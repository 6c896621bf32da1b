rtl/check/bdn_aperture_check.sv
rtl/check/bdn_compressor_check.sv
rtl/check/bdn_decompressor_check.sv
rtl/check/bdn_decompressor_load_check.sv
rtl/check/bdn_fetch_check.sv
rtl/check/bdn_fetch_verify_check.sv
rtl/check/bdn_header_mgr_check.sv
rtl/check/bdn_job_ctrl_check.sv
rtl/check/bdn_ring_check.sv
rtl/check/bdn_write_engine_check.sv
rtl/check/bdn_write_id_pool_check.sv
