-f rtl/ctr.f
-f dv/tb/ctr_tb.f
-f dv/tb/ctr_probe.f
-f dv/formal/ctr_props.f
+define+CTR_SAMPLE_COUNT_PATH=ctr_tb.u_dut.u_ingest.accepted_q
+define+CTR_SAMPLE_INDEX_PATH=ctr_tb.u_dut.u_ingest.popped_q
