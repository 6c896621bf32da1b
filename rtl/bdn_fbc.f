rtl/bdn_pkg.sv
rtl/units/bdn_fetch_pkg.sv
rtl/lib/bdn_fifo.sv
rtl/lib/bdn_skid.sv
rtl/lib/bdn_arbiter.sv
rtl/lib/bdn_reset_sync.sv
rtl/lib/bdn_ram_sp.sv
rtl/lib/bdn_ram_1r1w.sv
rtl/units/bdn_aperture_write.sv
rtl/units/bdn_aperture_read.sv
rtl/units/bdn_aperture.sv
rtl/units/bdn_compressor_lane.sv
rtl/units/bdn_compressor_assembler.sv
rtl/units/bdn_compressor.sv
rtl/units/bdn_write_engine_tracker.sv
rtl/units/bdn_write_id_pool.sv
rtl/units/bdn_write_engine.sv
rtl/units/bdn_header_cache.sv
rtl/units/bdn_header_mgr.sv
rtl/units/bdn_ring_bank.sv
rtl/units/bdn_ring_alloc.sv
rtl/units/bdn_ring_index.sv
rtl/units/bdn_ring_load.sv
rtl/units/bdn_ring.sv
rtl/units/bdn_fetch_tracker.sv
rtl/units/bdn_fetch_prefetch.sv
rtl/units/bdn_fetch_lookup.sv
rtl/units/bdn_fetch_miss.sv
rtl/units/bdn_fetch_dispatch.sv
rtl/units/bdn_fetch_verify.sv
rtl/units/bdn_fetch.sv
rtl/units/bdn_decompressor_parser.sv
rtl/units/bdn_decompressor_lane.sv
rtl/units/bdn_decompressor_output.sv
rtl/units/bdn_decompressor_load.sv
rtl/units/bdn_decompressor.sv
rtl/units/bdn_job_bitmap.sv
rtl/units/bdn_fault_filter.sv
rtl/units/bdn_fault_log.sv
rtl/units/bdn_job_regs.sv
rtl/units/bdn_job_ctrl.sv
rtl/bdn_fbc.sv
