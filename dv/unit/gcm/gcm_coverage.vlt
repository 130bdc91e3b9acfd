// ============================================================================
// gcm_coverage.vlt : coverage scope of the full datapath builds
// ============================================================================
`verilator_config

// The leaf test alone hits every S-box entry that can be reached. In the
// datapath builds each entry of every S-box instance became a branch of its
// own, which made those builds and their runs several times slower.
coverage_off -file "*spk_aes_sbox.v"
