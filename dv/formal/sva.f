+define+HDC_SVA_REAL_BANKS
-f dv/formal/sva_bank.f
-f dv/formal/sva_snoop.f
