-f dv/formal/sva_bank.f
-f dv/formal/sva_snoop.f
