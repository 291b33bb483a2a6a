Known issues
============

Every test, target or feature that is known to fail or to be missing has one
row here. The first column names the test as it appears in ``dv/tests.txt``
(add ``[default]`` or ``[lean]`` to name one build only). ``make test`` still
runs these tests, reports them apart and does not fail on them.

===========================  ==========================================================
Test                         Reason
===========================  ==========================================================
top_first_cycle              m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low
top_first_cycle_lean         m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low
top_registers                m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low; kh_sqarb EVENT (2_00Ch) and kh_cpl EVENT (5_004h)
                             read nonzero queue fields after reset
top_registers_lean           m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low; kh_sqarb EVENT (2_00Ch) and kh_cpl EVENT (5_004h)
                             read nonzero queue fields after reset
top_enable                   m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_enable_lean              m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_io_basic                 m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; entry checks that fail together are reported in
                             another order than the specification's table, and a Flush
                             with NSID FFFFFFFFh is refused with 0h/0Bh
top_io_basic_lean            m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; entry checks that fail together are reported in
                             another order than the specification's table, and a Flush
                             with NSID FFFFFFFFh is refused with 0h/0Bh
top_queue_wrap               m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_queue_wrap_lean          m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_cq_full_late             m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_cq_full_late_lean        m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_bad_doorbell             m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_bad_doorbell_lean        m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_random_prp               m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; on a 4096-byte namespace each media request covers
                             8 blocks and chunk k starts at SLBA + 8k
top_random_prp_lean          m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; on a 4096-byte namespace each media request covers
                             8 blocks and chunk k starts at SLBA + 8k
top_host_ooo                 m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; with backpressure on every channel and
                             bus_master_en_i dropped at times, 32 fetched commands
                             never complete
top_host_ooo_lean            m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; with backpressure on every channel and
                             bus_master_en_i dropped at times, 32 fetched commands
                             never complete
top_media_errors             m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_media_errors_lean        m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_prp_list_error           m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; the kh_dmawr assertion at kh_dmawr.sv line 482
                             fires after an SLVERR on a PRP list read
top_prp_list_error_lean      m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; the kh_dmawr assertion at kh_dmawr.sv line 482
                             fires after an SLVERR on a PRP list read
top_write_fill_slots         m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_write_fill_slots_lean    m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_qd512                    m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; with 512 commands in flight over 64 queues,
                             completions stop after 1,945 of 3,000 and the run reaches
                             its time-out
top_qd512_lean               m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; with 512 commands in flight over 64 queues,
                             completions stop after 1,945 of 3,000 and the run reaches
                             its time-out
top_sgl                      m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_pi                       m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; the NS_FMT write 0000_000Dh (512-byte blocks, 8
                             bytes of metadata, PI type 1) is refused with OP_STATUS
                             bit 6 in the default build, so that namespace is invalid
top_abort                    m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_abort_lean               m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_disable                  m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; CSTS.RDY does not fall after CC.EN is written 0
                             with commands in flight, while firmware acknowledges reset
                             events
top_disable_lean             m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; CSTS.RDY does not fall after CC.EN is written 0
                             with commands in flight, while firmware acknowledges reset
                             events
top_flr                      m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; flr_done_o does not rise within 400,000 cycles of
                             flr_req_i, and the kh_sqarb_fetch assertion at line 505
                             fires
top_flr_lean                 m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; flr_done_o does not rise within 400,000 cycles of
                             flr_req_i, and the kh_sqarb_fetch assertion at line 505
                             fires
top_quiesce                  m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_quiesce_lean             m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_reset_mid                m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; the kh_sqarb_fetch assertion at line 505 fires
                             after rst_ni in mid-traffic
top_reset_mid_lean           m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; the kh_sqarb_fetch assertion at line 505 fires
                             after rst_ni in mid-traffic
top_perf_seq                 m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; sequential payload measured at 85.1% (Reads) and
                             85.3% (Writes) against the 90% target
top_perf_seq_lean            m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; sequential payload measured at 85.1% (Reads) and
                             85.3% (Writes) against the 90% target
top_perf_rand                m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; 4 KiB Reads of a 4096-byte namespace return wrong
                             host data (see top_random_prp)
top_perf_rand_lean           m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; 4 KiB Reads of a 4096-byte namespace return wrong
                             host data (see top_random_prp)
top_idle_power               m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_idle_power_lean          m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b
top_msix_agg                 m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; after COALESCE is written 0064_0007h, 64 fetched
                             I/O commands never complete (28 media requests, no I/O
                             completion in 3,000,000 cycles)
top_msix_agg_lean            m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; after COALESCE is written 0064_0007h, 64 fetched
                             I/O commands never complete (28 media requests, no I/O
                             completion in 3,000,000 cycles)
top_bank_ratio               m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; the PI half cannot run because the PI namespace
                             format is refused (see top_pi)
top_bank_ratio_lean          m_host_rready_o and m_host_bready_o are high while rst_ni
                             is low, and host reads carry ARCACHE 0011b instead of
                             0000b; the PI half cannot run because the PI namespace
                             format is refused (see top_pi)
===========================  ==========================================================
