TESTS += lib_fifo
lib_fifo_FILES := dv/lib/tb_lib_fifo.f
lib_fifo_TOP   := tb_lib_fifo
lib_fifo_SEED  := 1
lib_fifo_ARGS  :=

TESTS += lib_async_fifo_fast_to_slow
lib_async_fifo_fast_to_slow_FILES := dv/lib/tb_lib_async_fifo.f
lib_async_fifo_fast_to_slow_TOP   := tb_lib_async_fifo
lib_async_fifo_fast_to_slow_SEED  := 1
lib_async_fifo_fast_to_slow_ARGS  :=

TESTS += lib_async_fifo_slow_to_fast
lib_async_fifo_slow_to_fast_FILES := dv/lib/tb_lib_async_fifo.f
lib_async_fifo_slow_to_fast_TOP   := tb_lib_async_fifo
lib_async_fifo_slow_to_fast_SEED  := 2
lib_async_fifo_slow_to_fast_ARGS  := +slow_to_fast

TESTS += lib_cdc
lib_cdc_FILES := dv/lib/tb_lib_cdc.f
lib_cdc_TOP   := tb_lib_cdc
lib_cdc_SEED  := 1
lib_cdc_ARGS  :=

TESTS += lib_port_reset
lib_port_reset_FILES := dv/lib/tb_lib_port_reset.f
lib_port_reset_TOP   := tb_lib_port_reset
lib_port_reset_SEED  := 1
lib_port_reset_ARGS  :=

TESTS += lib_port_reset_fast_mac
lib_port_reset_fast_mac_FILES := dv/lib/tb_lib_port_reset.f
lib_port_reset_fast_mac_TOP   := tb_lib_port_reset
lib_port_reset_fast_mac_SEED  := 5
lib_port_reset_fast_mac_ARGS  := +fast_mac

TESTS += lib_port_reset_random_init
lib_port_reset_random_init_FILES       := dv/lib/tb_lib_port_reset.f
lib_port_reset_random_init_TOP         := tb_lib_port_reset
lib_port_reset_random_init_SEED        := 3
lib_port_reset_random_init_ARGS        := +core_reset_only
lib_port_reset_random_init_RANDOM_INIT := alk_port_reset alk_sync_bit alk_sync_reset

TESTS += lib_port_drain
lib_port_drain_FILES := dv/lib/tb_lib_port_drain.f
lib_port_drain_TOP   := tb_lib_port_drain
lib_port_drain_SEED  := 1
lib_port_drain_ARGS  :=

TESTS += lib_rr_arb
lib_rr_arb_FILES := dv/lib/tb_lib_rr_arb.f
lib_rr_arb_TOP   := tb_lib_rr_arb
lib_rr_arb_SEED  := 1
lib_rr_arb_ARGS  :=

TESTS += lib_ram
lib_ram_FILES := dv/lib/tb_lib_ram.f
lib_ram_TOP   := tb_lib_ram
lib_ram_SEED  := 1
lib_ram_ARGS  :=

TESTS += lib_ram_asap7
lib_ram_asap7_FILES := dv/lib/tb_lib_ram_asap7.f
lib_ram_asap7_TOP   := tb_lib_ram
lib_ram_asap7_SEED  := 1
lib_ram_asap7_ARGS  :=
