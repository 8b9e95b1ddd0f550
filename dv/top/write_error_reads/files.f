-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
-f dv/top/common/bench.f
+define+TB_TEST=test_write_error_reads
