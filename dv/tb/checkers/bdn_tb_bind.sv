// Cover points of the test plan, taken from inside the units
bind bdn_fbc bdn_tb_cover u_tb_cover (
    .clk(clk),
    .rst_n(rst_n),
    .job_start(job_start),
    .traffic(!apt_job_idle || !wre_job_idle || !fch_job_idle),
    .log_pushed(u_job_ctrl.u_fault_log.log_pushed),
    .log_cause(u_job_ctrl.u_fault_log.pass_record.cause),
    .log_dropped(u_job_ctrl.u_fault_log.log_dropped),
    .conceal_slverr_mode(job_desc.conceal_slverr),
    .dispatch_valid(fch_dcp_valid),
    .dispatch_ready(dcp_fch_ready),
    .dispatch(fch_dcp_dispatch),
    .fetch_event(fch_job_event),
    .stale(fch_job_stale),
    .tracker_busy(u_fetch.u_tracker.busy_q),
    .tracker_quarantine(u_fetch.u_tracker.quarantine_q),
    .miss_stall        (u_fetch.u_miss.request_valid && !u_fetch.u_miss.job_abort
        && !u_fetch.u_miss.match_found && !u_fetch.u_miss.alloc_found),
    .region_stall(fch_rng_alloc_valid && u_ring.u_alloc.accept && !rng_fch_alloc_ready),
    .region_plane(fch_rng_alloc_plane),
    .alloc_fire(u_ring.u_alloc.alloc_fire),
    .alloc_plane(u_ring.u_alloc.alloc_plane),
    .alloc_past_end(u_ring.u_alloc.head_past_end),
    .window_skip(u_ring.u_index.read_advance && u_ring.u_index.read_skip),
    .marker_push(u_fetch.u_dispatch.marker_push),
    .marker_plane(u_fetch.u_dispatch.lookup_queue_entry.pos.plane),
    .marker_waiting({u_fetch.u_dispatch.waiting_q[1].valid, u_fetch.u_dispatch.waiting_q[0].valid}),
    .marker_active({u_fetch.u_dispatch.active_q[1].valid, u_fetch.u_dispatch.active_q[0].valid}),
    .verify_decide(u_fetch.u_verify.state_q == u_fetch.u_verify.VERIFY_DECIDE),
    .verify_failed(u_fetch.u_verify.failed_q),
    .verify_crc_match(u_fetch.u_verify.crc_q == u_fetch.u_verify.field_q),
    .header_ack_valid(wre_hdr_valid),
    .header_ack_ready(hdr_wre_ready),
    .header_ack(wre_hdr_ack)
);

// A retry is pending from the failed first attempt until the second one is
// answered or times out
bind bdn_write_engine_tracker bdn_tb_cover_write u_tb_cover_write (
    .clk(clk),
    .rst_n(rst_n),
    .job_abort(job_abort),
    .retry_pending (state_q == TRACK_RETRY || (attempt_q && (state_q == TRACK_REQUEST
        || state_q == TRACK_ISSUED || state_q == TRACK_BUSY))),
    .retry_done(state_q == TRACK_BUSY && attempt_q && active_response && !response_error),
    .retry_failed(attempt_failed && attempt_q),
    .reads_all_busy(bdn_tb_top.u_dut.u_fetch.u_tracker.busy_q == '1)
);
