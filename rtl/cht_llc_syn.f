rtl/cht_pkg.sv
rtl/cht_dp_pkg.sv
rtl/cht_fifo.sv
rtl/cht_ram_1rw.sv
rtl/cht_ram_1rw_asap7.sv
rtl/cht_ram_1rw_staged.sv
rtl/cht_ram_1rw_group_asap7.sv
rtl/cht_ram_1rw_staged_asap7.sv
rtl/cht_ram_1r1w.sv
rtl/cht_ram_1r1w_asap7.sv
rtl/cht_hash.sv
rtl/cht_up_check.sv
rtl/cht_up_guard.sv
rtl/cht_up_queue.sv
rtl/cht_up_order.sv
rtl/cht_up_wdb.sv
rtl/cht_up_admit.sv
rtl/cht_up_rsp.sv
rtl/cht_up_port.sv
rtl/cht_tag_lfsr.sv
rtl/cht_tag_arb.sv
rtl/cht_tag_compare.sv
rtl/cht_tag_decide.sv
rtl/cht_dom_alloc.sv
rtl/cht_tag_prep.sv
rtl/cht_tag_pipe.sv
rtl/cht_order_tickets.sv
rtl/cht_mshr_pick.sv
rtl/cht_mshr_entry.sv
rtl/cht_mshr_offer.sv
rtl/cht_mshr_serve.sv
rtl/cht_mshr.sv
rtl/cht_dp_restore.sv
rtl/cht_dp_fill_buf.sv
rtl/cht_dp_wb_buf.sv
rtl/cht_dp_rd.sv
rtl/cht_dp_cmdq.sv
rtl/cht_data_path.sv
rtl/cht_salt_walker.sv
rtl/cht_salt_mgr.sv
rtl/cht_apb_regs.sv
rtl/cht_llc.sv
