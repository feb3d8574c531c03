dv/cov/lnd_llc_cov.sv
dv/cov/lnd_cov_bind.sv
