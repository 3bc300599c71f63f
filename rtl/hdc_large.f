-f rtl/hdc.f
-GBUILD=0
