`verilator_config

// Keep the package scope, which Verilator drops along with the points of its functions
public -module "dbp_pkg" -var "PcWidth"
