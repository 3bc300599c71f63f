-f rtl/hdc.f
-GBUILD=1
