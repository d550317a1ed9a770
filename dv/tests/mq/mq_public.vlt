// Ports reached through VPI
`verilator_config

public_flat_rw -module "dbp_mq" -var "*_i"
public_flat_rw -module "dbp_mq" -var "*_ni"
public_flat_rw -module "dbp_mq" -var "*_o"
