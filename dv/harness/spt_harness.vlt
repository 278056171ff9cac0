`verilator_config

// one engine class serves all sixteen instances, which keeps the harness build short
no_inline -module "spt_engine"
