-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
-f dv/top/common/bench.f
+define+TB_TOP=tb_throughput
+define+TB_TEST=test_throughput
+define+TB_REGION_BYTES=4194304
