TESTS += csr_regs
csr_regs_FILES := dv/csr/tb_csr.f
csr_regs_TOP   := tb_csr
csr_regs_SEED  := 1
csr_regs_ARGS  := +test=regs

TESTS += csr_regs_16
csr_regs_16_FILES := dv/csr/tb_csr.f
csr_regs_16_TOP   := tb_csr
csr_regs_16_SEED  := 2
csr_regs_16_ARGS  := -G NUM_PORTS=16 +test=regs

TESTS += csr_table
csr_table_FILES := dv/csr/tb_csr.f
csr_table_TOP   := tb_csr
csr_table_SEED  := 3
csr_table_ARGS  := +test=table

TESTS += csr_counters
csr_counters_FILES := dv/csr/tb_csr.f
csr_counters_TOP   := tb_csr
csr_counters_SEED  := 4
csr_counters_ARGS  := +test=counters

TESTS += csr_mac
csr_mac_FILES := dv/csr/tb_csr.f
csr_mac_TOP   := tb_csr
csr_mac_SEED  := 5
csr_mac_ARGS  := +test=mac

TESTS += csr_time
csr_time_FILES := dv/csr/tb_csr.f
csr_time_TOP   := tb_csr
csr_time_SEED  := 6
csr_time_ARGS  := +test=time

TESTS += csr_reset
csr_reset_FILES := dv/csr/tb_csr.f
csr_reset_TOP   := tb_csr
csr_reset_SEED  := 7
csr_reset_ARGS  := +test=reset

TESTS += csr_all
csr_all_FILES := dv/csr/tb_csr.f
csr_all_TOP   := tb_csr
csr_all_SEED  := 8
csr_all_ARGS  := +test=all

TESTS += csr_status
csr_status_FILES := dv/csr/tb_csr.f
csr_status_TOP   := tb_csr
csr_status_SEED  := 9
csr_status_ARGS  := +test=status

TESTS += csr_counters_16
csr_counters_16_FILES := dv/csr/tb_csr.f
csr_counters_16_TOP   := tb_csr
csr_counters_16_SEED  := 10
csr_counters_16_ARGS  := -G NUM_PORTS=16 +test=counters

TESTS += csr_commit
csr_commit_FILES := dv/csr/tb_csr.f
csr_commit_TOP   := tb_csr
csr_commit_SEED  := 11
csr_commit_ARGS  := +test=commit

TESTS += csr_step
csr_step_FILES := dv/csr/tb_csr.f
csr_step_TOP   := tb_csr
csr_step_SEED  := 12
csr_step_ARGS  := +test=step

TESTS += csr_sched
csr_sched_FILES := dv/csr/tb_csr.f
csr_sched_TOP   := tb_csr
csr_sched_SEED  := 13
csr_sched_ARGS  := -G NUM_PORTS=16 +test=sched

TESTS += csr_irq
csr_irq_FILES := dv/csr/tb_csr.f
csr_irq_TOP   := tb_csr
csr_irq_SEED  := 14
csr_irq_ARGS  := +test=irq

TESTS += csr_runt
csr_runt_FILES := dv/csr/tb_csr.f
csr_runt_TOP   := tb_csr
csr_runt_SEED  := 15
csr_runt_ARGS  := +test=runt

TESTS += csr_runt_16
csr_runt_16_FILES := dv/csr/tb_csr.f
csr_runt_16_TOP   := tb_csr
csr_runt_16_SEED  := 16
csr_runt_16_ARGS  := -G NUM_PORTS=16 +test=runt

TESTS += csr_cnt_ram
csr_cnt_ram_FILES := dv/csr/tb_csr_cnt_ram.f
csr_cnt_ram_TOP   := tb_csr_cnt_ram
csr_cnt_ram_SEED  := 17
csr_cnt_ram_ARGS  :=

TESTS += csr_step_reads
csr_step_reads_FILES := dv/csr/tb_csr.f
csr_step_reads_TOP   := tb_csr
csr_step_reads_SEED  := 18
csr_step_reads_ARGS  := +test=step_reads

TESTS += csr_counter_latency
csr_counter_latency_FILES := dv/csr/tb_csr.f
csr_counter_latency_TOP   := tb_csr
csr_counter_latency_SEED  := 31
csr_counter_latency_ARGS  := -G NUM_PORTS=16 +test=counter_latency

TESTS += csr_commit_step
csr_commit_step_FILES := dv/csr/tb_csr.f
csr_commit_step_TOP   := tb_csr
csr_commit_step_SEED  := 32
csr_commit_step_ARGS  := +test=commit_step

TESTS += csr_commit_set
csr_commit_set_FILES := dv/csr/tb_csr.f
csr_commit_set_TOP   := tb_csr
csr_commit_set_SEED  := 33
csr_commit_set_ARGS  := +test=commit_set

TESTS += csr_long
csr_long_FILES := dv/csr/tb_csr.f
csr_long_TOP   := tb_csr
csr_long_SEED  := 34
csr_long_ARGS  := +test=long

TESTS += csr_long_16
csr_long_16_FILES := dv/csr/tb_csr.f
csr_long_16_TOP   := tb_csr
csr_long_16_SEED  := 35
csr_long_16_ARGS  := -G NUM_PORTS=16 +test=long

TESTS += csr_strobes
csr_strobes_FILES := dv/csr/tb_csr.f
csr_strobes_TOP   := tb_csr
csr_strobes_SEED  := 69
csr_strobes_ARGS  := +test=strobes

TESTS += csr_strobes_16
csr_strobes_16_FILES := dv/csr/tb_csr.f
csr_strobes_16_TOP   := tb_csr
csr_strobes_16_SEED  := 70
csr_strobes_16_ARGS  := -G NUM_PORTS=16 +test=strobes
