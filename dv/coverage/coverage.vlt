`verilator_config
// Count the RTL only
coverage_off -file "*dv/*"

// Every covergroup handle stays a member of its module. A handle whose sample calls are all
// optimized away is otherwise made a local of the constructor, and the group is freed while
// the coverage file still counts its bins, which then read as large counts.
public_flat_rw -module "sl_*_cov" -var "*_cg"
