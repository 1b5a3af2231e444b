-f dv/unit/gram_chol/gram_chol.f
dv/unit/gram_chol/tb_gram_chol.sv
