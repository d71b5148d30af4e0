+incdir+rtl
rtl/fakeregfile_32x46.v
rtl/fakeregfile_64x64.v
rtl/kmc_ram_1r1w.v
rtl/kmc_fifo_ptr.v
rtl/kmc_map.v
rtl/kmc_axi_port_fifo.v
rtl/kmc_axi_port_split.v
rtl/kmc_axi_port_wbuf.v
rtl/kmc_axi_port_rob.v
rtl/kmc_axi_port.v
rtl/kmc_arb.v
rtl/kmc_cmdq_hit.v
rtl/kmc_cmdq_age.v
rtl/kmc_cmdq_rd_cam.v
rtl/kmc_cmdq_wr_cam.v
rtl/kmc_cmdq_count.v
rtl/kmc_cmdq_hazard.v
rtl/kmc_cmdq_issue.v
rtl/kmc_cmdq.v
rtl/kmc_sched_pick.v
rtl/kmc_sched_select.v
rtl/kmc_sched_entry.v
rtl/kmc_sched_summary.v
rtl/kmc_sched_refresh.v
rtl/kmc_sched_close.v
rtl/kmc_sched_bypass.v
rtl/kmc_sched_queue.v
rtl/kmc_sched_row.v
rtl/kmc_sched_order.v
rtl/kmc_sched_direction.v
rtl/kmc_sched.v
rtl/kmc_bank_timer.v
rtl/kmc_bank_tset.v
rtl/kmc_bank_state.v
rtl/kmc_bank_rank.v
rtl/kmc_bank_slots.v
rtl/kmc_bank.v
rtl/kmc_dp_write.v
rtl/kmc_dp_read.v
rtl/kmc_dp.v
rtl/kmc_ref.v
rtl/kmc_channel_queues.v
rtl/kmc_channel.v
rtl/kmc_init.v
rtl/kmc_pwr_channel.v
rtl/kmc_pwr.v
rtl/kmc_csr_counters.v
rtl/kmc_csr_apb.v
rtl/kmc_csr_shadow.v
rtl/kmc_csr_log.v
rtl/kmc_csr_irq.v
rtl/kmc_csr.v
rtl/kmc_top_ports.v
rtl/kmc_top_channels.v
rtl/kmc_top.v
rtl/kmc_single.v
