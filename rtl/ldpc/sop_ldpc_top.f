rtl/ldpc/sop_ldpc_pkg.sv
rtl/ldpc/sop_ldpc_tables_pkg.sv
rtl/sop_ram_1r1w.sv
rtl/sop_ram_1rw.sv
rtl/sop_clock_gate.sv
rtl/sop_fifo.sv
rtl/ldpc/sop_ldpc_core.sv
rtl/ldpc/sop_ldpc_core_replay.sv
rtl/ldpc/sop_ldpc_graph.sv
rtl/ldpc/sop_ldpc_harq.sv
rtl/ldpc/sop_ldpc_harq_load.sv
rtl/ldpc/sop_ldpc_harq_touch.sv
rtl/ldpc/sop_ldpc_host.sv
rtl/ldpc/sop_ldpc_host_regs.sv
rtl/ldpc/sop_ldpc_host_result.sv
rtl/ldpc/sop_ldpc_host_seq.sv
rtl/ldpc/sop_ldpc_host_setup.sv
rtl/ldpc/sop_ldpc_lane.sv
rtl/ldpc/sop_ldpc_lane_less.sv
rtl/ldpc/sop_ldpc_lane_ripple.sv
rtl/ldpc/sop_ldpc_lane_select.sv
rtl/ldpc/sop_ldpc_lanes.sv
rtl/ldpc/sop_ldpc_lanes_group.sv
rtl/ldpc/sop_ldpc_output.sv
rtl/ldpc/sop_ldpc_output_crc.sv
rtl/ldpc/sop_ldpc_ratercv.sv
rtl/ldpc/sop_ldpc_ratercv_request.sv
rtl/ldpc/sop_ldpc_ratercv_transpose.sv
rtl/ldpc/sop_ldpc_shift_hold.sv
rtl/ldpc/sop_ldpc_shift_lane.sv
rtl/ldpc/sop_ldpc_shift.sv
rtl/ldpc/sop_ldpc_top.sv
