+define+KRN_BUILD_SMALL
+incdir+${KRN_ROOT}/rtl/common
+incdir+${KRN_ROOT}/rtl/ingress
${KRN_ROOT}/rtl/common/krn_pkg.sv
${KRN_ROOT}/rtl/common/krn_ram_1r1w.sv
${KRN_ROOT}/rtl/common/krn_reset_sync.sv
${KRN_ROOT}/rtl/common/krn_fifo.sv
${KRN_ROOT}/rtl/common/krn_rr_arb.sv
${KRN_ROOT}/rtl/common/krn_lfsr.sv
${KRN_ROOT}/rtl/ingress/krn_ingress_cell_fifo.sv
${KRN_ROOT}/rtl/ingress/krn_ingress_rx.sv
${KRN_ROOT}/rtl/ingress/krn_ingress_parse.sv
${KRN_ROOT}/rtl/ingress/krn_ingress_writer.sv
${KRN_ROOT}/rtl/ingress/krn_ingress_qcharge.sv
${KRN_ROOT}/rtl/ingress/krn_ingress.sv
${KRN_ROOT}/rtl/ingress/krn_mc_repl.sv
${KRN_ROOT}/rtl/alloc/krn_free_list.sv
${KRN_ROOT}/rtl/alloc/krn_rel_queue.sv
${KRN_ROOT}/rtl/alloc/krn_rel_xbar.sv
${KRN_ROOT}/rtl/alloc/krn_rel_unit.sv
${KRN_ROOT}/rtl/alloc/krn_cell_alloc.sv
${KRN_ROOT}/rtl/alloc/krn_cell_buffer.sv
${KRN_ROOT}/rtl/admission/krn_adm_group.sv
${KRN_ROOT}/rtl/admission/krn_adm_queue.sv
${KRN_ROOT}/rtl/admission/krn_adm_pool.sv
${KRN_ROOT}/rtl/admission/krn_adm_wred_curve.sv
${KRN_ROOT}/rtl/admission/krn_adm_wred_draw.sv
${KRN_ROOT}/rtl/admission/krn_adm_decide.sv
${KRN_ROOT}/rtl/admission/krn_admission.sv
${KRN_ROOT}/rtl/qm/krn_qm_pool.sv
${KRN_ROOT}/rtl/qm/krn_qm_xblock.sv
${KRN_ROOT}/rtl/qm/krn_qm_pick.sv
${KRN_ROOT}/rtl/qm/krn_qm_rd_arb.sv
${KRN_ROOT}/rtl/qm/krn_qm.sv
${KRN_ROOT}/rtl/egress/krn_ret_store.sv
${KRN_ROOT}/rtl/egress/krn_egress_window.sv
${KRN_ROOT}/rtl/egress/krn_pfc_builder.sv
${KRN_ROOT}/rtl/egress/krn_tx_rel_queue.sv
${KRN_ROOT}/rtl/egress/krn_ecn_edit.sv
${KRN_ROOT}/rtl/egress/krn_shaper.sv
${KRN_ROOT}/rtl/egress/krn_sched.sv
${KRN_ROOT}/rtl/egress/krn_egress_gate.sv
${KRN_ROOT}/rtl/egress/krn_egress_pfc.sv
${KRN_ROOT}/rtl/egress/krn_egress_lead.sv
${KRN_ROOT}/rtl/egress/krn_egress.sv
${KRN_ROOT}/rtl/read/krn_read_xbar.sv
${KRN_ROOT}/rtl/read/krn_read_port.sv
${KRN_ROOT}/rtl/read/krn_read_engine.sv
${KRN_ROOT}/rtl/pfc/krn_pfc_rx.sv
${KRN_ROOT}/rtl/pfc/krn_pfc_tx.sv
${KRN_ROOT}/rtl/pfc/krn_pfc_ctrl.sv
${KRN_ROOT}/rtl/pfc/krn_pfc_watchdog.sv
${KRN_ROOT}/rtl/csr/krn_csr_pkg.sv
${KRN_ROOT}/rtl/csr/krn_csr_port.sv
${KRN_ROOT}/rtl/csr/krn_csr_settings.sv
${KRN_ROOT}/rtl/csr/krn_csr_count_bank.sv
${KRN_ROOT}/rtl/csr/krn_csr_counters.sv
${KRN_ROOT}/rtl/csr/krn_csr_peaks.sv
${KRN_ROOT}/rtl/csr/krn_csr.sv
${KRN_ROOT}/rtl/top/krn_tm.sv
