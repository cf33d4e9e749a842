Test plan
=========

Every test below is a line of ``dv/tests/tests.txt`` and runs in ``make
test`` on a fixed seed. Top-level tests check every result against the
reference model of the testbench (:doc:`testbench`), which is written from
:doc:`interface`; unit tests check against behavioural models in their own
testbenches. The command-engine tests are described in :doc:`test_plan_host`.
Cover points are checked by the tests themselves: a test fails when the
situation it exists for did not occur (for example, ``bkt_random`` fails
unless it saw hits, misses, errors and ties). Line and branch coverage in
Verilator is not measured yet.

Features and tests
------------------

=====================================  ==============================================  ======================================
Feature                                Tests                                           Cover points
=====================================  ==============================================  ======================================
Lookup against the linear search       ``four_rule`` (Table 1 of the endpoint-cutting  Hits in every tree, misses, ties on
                                       paper), ``random_lookup``,                      priority, no-op levels, leaf roots,
                                       ``random_lookup_seed2``, ``tree_random``,       skip levels, merged buckets
                                       ``bkt_random``, ``res_random``
Key profiles                           ``key_profiles``, ``key_random``,               Non-identity profiles, width 0,
                                       ``key_identity``                                windows past bit 511
Fixed latency and full rate            ``latency``, ``throughput_200k``,               Every key at the same latency; 200K
                                       ``finding7_fifo``, ``gen_rate``                 keys with no stall and no bubble
Backpressure                           ``backpressure``, ``res_random``                Long stalls, a full result FIFO
Reset and memory clear                 ``first_key_after_reset``,                      A key offered in the first cycle, a
                                       ``reset_mid_traffic``, ``csr_first_cycle``,     reset with results held, a CSR read
                                       ``host_reset_first_cycle``                      in the first cycle
Generations and interlock              ``finding1_base_write``,                        Base writes of generation 1 under
                                       ``finding2_commit_backpressure``,               generation-0 traffic, COMMIT with
                                       ``finding12_back_to_back_commit``,              both generations in flight, two
                                       ``gen_interlock``, ``gen_commit_wait``,         COMMITs with no key between them
                                       ``gen_commit_pair``, ``gen_one_at_a_time``,
                                       ``gen_random_1`` to ``gen_random_3``
Update share and write rate            ``gen_share``, ``host_write_rate``              Writes landing with keys in 119 of
                                                                                       120 cycles across COMMITs
Table access under traffic             ``tree_access_under_traffic``,                  Operations waiting for a free cycle
                                       ``bkt_access_under_traffic``, ``res_random``
ECC and malformed tables               ``finding11_malformed``, ``tree_ecc``,          Single and double errors in node,
                                       ``tree_malformed``, ``bkt_ecc``,                slot and action words; every case of
                                       ``upd_read_ecc``, ``common_ecc``                the malformed list
Command engine                         ``host_*`` (top level), ``upd_*`` (unit)        See :doc:`test_plan_host`
Registers and header                   ``regs_header``, ``csr_first_cycle``            Header values equal the RTL's
Shared pieces                          ``common_ecc``, ``common_ram``,                 Every single-bit error, macro tiling,
                                       ``common_fifo``, ``common_delay``               FIFO full and empty
Table builder                          ``builder_unit``, ``builder_fit``               Walker equal to linear search; the
                                                                                       fit targets
=====================================  ==============================================  ======================================

Not covered yet
---------------

* The overflow bank, the counters and the scrubber are not built. Their cases
  stay in the plan: an overflow entry with a flipped bit must be corrected
  or fail closed (design review row 15), a counter scrub must reach both
  copies under gaps of one parity (row 16), repeated hits on one counter at
  forwarding distance with a read-and-clear between them, a scrub write-back
  racing a host write to the same word, and ``CTR_RD`` under keys in 119 of
  120 cycles (row 10).
* The formal proofs of the write interlock and of in-order delivery are not
  written.
* Line and branch coverage, and the testbench in Verilator, are not run.
