`verilator_config

// Only the wrapper's ports need VPI access, and a fully public design simulates several times slower.
public_flat_rw -module "tls_cocotb_top" -var "*"
