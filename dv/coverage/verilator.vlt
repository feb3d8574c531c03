// Coverage of the testbenches
`verilator_config

// Leave the testbenches, models and checkers uninstrumented, because their points would only
// swell the large models' C++ and no figure reads them. The covergroups of dv/cov stay in.
coverage_off -file "dv/bfm/*"
coverage_off -file "dv/chk/*"
coverage_off -file "dv/ctrl/*"
coverage_off -file "dv/data_array/*"
coverage_off -file "dv/evict/*"
coverage_off -file "dv/gate/*"
coverage_off -file "dv/maint/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/port/*"
coverage_off -file "dv/slice/*"
coverage_off -file "dv/stash/*"
coverage_off -file "dv/top/*"
coverage_off -file "dv/xbar/*"
coverage_off -file "dv/dmc/*"
coverage_off -file "dv/sys/*"

// The DRAM controller's line and branch coverage is not measured until its coverage run joins,
// so its RTL is built uninstrumented too
coverage_off -file "rtl/dmc/*"
coverage_off -file "rtl/common/lnd_cdc_*"
