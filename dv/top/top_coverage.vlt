// ============================================================================
// top_coverage.vlt : coverage scope of the top-level builds
// ============================================================================
`verilator_config

// The GCM leaf unit test hits every reachable S-box entry. In the top-level
// builds each entry of every S-box instance of the GCMs and the key store
// would be a branch of its own, which makes the coverage builds and their
// runs several times slower for no line that the leaf test leaves unhit.
coverage_off -file "*spk_aes_sbox.v"
