rtl/lib/alk_sync_bit.v
rtl/lib/alk_sync_reset.v
rtl/lib/alk_reset_stage.v
rtl/lib/alk_port_reset.v
rtl/lib/alk_cdc_pulse.v
rtl/lib/alk_cdc_bundle.v
rtl/lib/alk_async_fifo.v
rtl/lib/alk_fifo.v
rtl/lib/alk_rr_arb.v
rtl/lib/alk_list_timer_add.v
rtl/lib/alk_list_timer_view.v
rtl/lib/alk_list_timer_change.v
rtl/lib/alk_list_timer_seq.v
rtl/lib/alk_list_timer_status.v
rtl/lib/alk_list_timer.v
rtl/lib/alk_ram_sp.v
rtl/lib/alk_ram_1r1w.v
