# unit tests, one folder each
UNIT_TESTS := $(patsubst dv/unit/%/test.f,%,$(wildcard dv/unit/*/test.f))

# the primitives start from a random register state
fifo_RANDOM_INIT := 1
rr_arb_RANDOM_INIT := 1
rst_sync_RANDOM_INIT := 1

# so do the units whose tests reset them in mid-traffic
evict_RANDOM_INIT := 1
mem_RANDOM_INIT := 1

# top-level tests on the shared bench in dv/tb

# one instance, hits and misses
TOP_TESTS += smoke
smoke_ARGS := +test=smoke
smoke_SEED := 1

TOP_TESTS += basic_rw
basic_rw_ARGS := +test=basic_rw +cycles=20000
basic_rw_SEED := 2

TOP_TESTS += regs_top
regs_top_ARGS := +test=regs
regs_top_SEED := 3

# the register header is compiled on its own and drives a register test from C
TOP_TESTS += regs_header
regs_header_ARGS := +test=regs_header +root=$(CURDIR)
regs_header_SEED := 74

TOP_TESTS += counters
counters_ARGS := +test=counters +cycles=3000
counters_SEED := 73

TOP_TESTS += maint_flush
maint_flush_ARGS := +test=maint_flush
maint_flush_SEED := 71

TOP_TESTS += maint_inval
maint_inval_ARGS := +test=maint_inval
maint_inval_SEED := 72

# two instances and the third agent
TOP_TESTS += share_xfer
share_xfer_ARGS := +test=share_xfer +cycles=20000
share_xfer_SEED := 4

# corner cases of the requirements
TOP_TESTS += race_inv_rdown
race_inv_rdown_ARGS := +test=race_inv_rdown
race_inv_rdown_SEED := 5

TOP_TESTS += store_victim
store_victim_ARGS := +test=store_victim
store_victim_SEED := 6

TOP_TESTS += victim_wait
victim_wait_ARGS := +test=victim_wait
victim_wait_SEED := 9

TOP_TESTS += race_upgrade
race_upgrade_ARGS := +test=race_upgrade
race_upgrade_SEED := 7

TOP_TESTS += host_cases
host_cases_ARGS := +test=host_cases
host_cases_SEED := 27

TOP_TESTS += pipe_cases
pipe_cases_ARGS := +test=pipe_cases
pipe_cases_SEED := 28
pipe_cases_TIMEOUT := 1200

TOP_TESTS += mshr_full
mshr_full_ARGS := +test=mshr_full +cycles=20000
mshr_full_SEED := 8

TOP_TESTS += order_port
order_port_ARGS := +test=order_port
order_port_SEED := 10

# design review cases
TOP_TESTS += dr1_order
dr1_order_ARGS := +test=dr1_order
dr1_order_SEED := 11

TOP_TESTS += dr2_rmw
dr2_rmw_ARGS := +test=dr2_rmw
dr2_rmw_SEED := 12

TOP_TESTS += dr3_snoop_capture
dr3_snoop_capture_ARGS := +test=dr3_snoop_capture
dr3_snoop_capture_SEED := 13

TOP_TESTS += dr4_victim_taken
dr4_victim_taken_ARGS := +test=dr4_victim_taken
dr4_victim_taken_SEED := 14

TOP_TESTS += dr7_capture
dr7_capture_ARGS := +test=dr7_capture +cycles=10000
dr7_capture_SEED := 17

TOP_TESTS += dr9_sdb_mix
dr9_sdb_mix_ARGS := +test=dr9_sdb_mix +cycles=20000
dr9_sdb_mix_SEED := 19

TOP_TESTS += dr10_rsp_stall
dr10_rsp_stall_ARGS := +test=dr10_rsp_stall +cycles=10000
dr10_rsp_stall_SEED := 20

# errors, reset and start-up
TOP_TESTS += eng_err
eng_err_ARGS := +test=eng_err +cycles=20000
eng_err_SEED := 21

TOP_TESTS += grant_err
grant_err_ARGS := +test=grant_err +cycles=20000 +grant_err=5
grant_err_SEED := 22

TOP_TESTS += unexpected
unexpected_ARGS := +test=unexpected +cycles=5000
unexpected_SEED := 26

TOP_TESTS += reset_mid
reset_mid_ARGS := +test=reset_mid
reset_mid_SEED := 23

TOP_TESTS += reset_first
reset_first_ARGS := +test=reset_first
reset_first_SEED := 24

TOP_TESTS += reset_walk
reset_walk_ARGS := +test=reset_walk
reset_walk_SEED := 75

TOP_TESTS += reset_flip
reset_flip_ARGS := +test=reset_flip
reset_flip_SEED := 76

TOP_TESTS += apb_first
apb_first_ARGS := +test=apb_first
apb_first_SEED := 77

TOP_TESTS += rand_init
rand_init_ARGS := +test=rand_long +cycles=10000
rand_init_SEED := 25
rand_init_RANDOM_INIT := 1

# whole-line writes and adds of both instances and the third agent on four lines
TOP_TESTS += contention
contention_ARGS := +test=contention +cycles=20000
contention_SEED := 37

TOP_TESTS += contention_slow_host
contention_slow_host_ARGS := +test=contention +cycles=40000 +rt=600
contention_slow_host_SEED := 38

# starvation patterns of a full set, merging entries and refused replays
TOP_TESTS += fp_ways
fp_ways_ARGS := +test=fp_ways +cycles=30000
fp_ways_SEED := 94

TOP_TESTS += fp_merge
fp_merge_ARGS := +test=fp_merge +cycles=30000
fp_merge_SEED := 95

TOP_TESTS += fp_replay
fp_replay_ARGS := +test=fp_replay +cycles=30000
fp_replay_SEED := 196

# bursts of snoops under streaming, replays among stores, merges against a waiting miss, and
# throttled responses, each request and snoop checked against its bound
TOP_TESTS += snoop_burst
snoop_burst_ARGS := +test=snoop_burst
snoop_burst_SEED := 97

TOP_TESTS += store_holdback
store_holdback_ARGS := +test=store_holdback
store_holdback_SEED := 98

# eight MSHR entries, so that eight lines can hold every entry
TOP_TESTS += merge_bound
merge_bound_ARGS := +test=merge_bound +cycles=30000
merge_bound_SEED := 99
merge_bound_LIST := dv/tb/tb_small.f

TOP_TESTS += bound_throttle
bound_throttle_ARGS := +test=bound_throttle +cycles=30000
bound_throttle_SEED := 100

TOP_TESTS += bound_throttle_small
# the adds of three agents to one sector under throttled responses can pass the model's default of 4,096
# legal values per sector
bound_throttle_small_ARGS := +test=bound_throttle +cycles=40000 +model_limit=16384
bound_throttle_small_SEED := 100
bound_throttle_small_LIST := dv/tb/tb_small.f

TOP_TESTS += error_fill_merge
error_fill_merge_ARGS := +test=error_fill_merge
error_fill_merge_SEED := 101

TOP_TESTS += snoop_storm
snoop_storm_ARGS := +test=snoop_storm
snoop_storm_SEED := 102

TOP_TESTS += snoop_dirty
snoop_dirty_ARGS := +test=snoop_dirty
snoop_dirty_SEED := 103

# dirty victims of full sets under a host that answers within a few cycles, swept over the phase of
# the reply, and each request checked against the completion bound
TOP_TESTS += victim_offer_phase
victim_offer_phase_ARGS := +test=victim_offer_phase
victim_offer_phase_SEED := 104
victim_offer_phase_LIST := dv/tb/tb_small.f

TOP_TESTS += victim_offer_random
victim_offer_random_ARGS := +test=victim_offer_random +cycles=40000
victim_offer_random_SEED := 107
victim_offer_random_LIST := dv/tb/tb_small.f

TOP_TESTS += victim_offer_random_long
victim_offer_random_long_ARGS := +test=victim_offer_random +cycles=60000
victim_offer_random_long_SEED := 202
victim_offer_random_long_LIST := dv/tb/tb_small.f

TOP_TESTS += victim_offer_random_long_2
victim_offer_random_long_2_ARGS := +test=victim_offer_random +cycles=80000
victim_offer_random_long_2_SEED := 301
victim_offer_random_long_2_LIST := dv/tb/tb_small.f

# fill and error counts of dropped grants and of errors recorded in one cycle
TOP_TESTS += fill_count_dropped
fill_count_dropped_ARGS := +test=fill_count_dropped
fill_count_dropped_SEED := 105

TOP_TESTS += error_count_burst
error_count_burst_ARGS := +test=error_count_burst
error_count_burst_SEED := 106

# requests, snoops and bias flips swept one cycle a round across the eviction of a dirty line
TOP_TESTS += edge_evict_host
edge_evict_host_ARGS := +test=edge_evict_host
edge_evict_host_SEED := 411

TOP_TESTS += edge_evict_host_small
edge_evict_host_small_ARGS := +test=edge_evict_host
edge_evict_host_small_SEED := 412
edge_evict_host_small_LIST := dv/tb/tb_small.f

TOP_TESTS += edge_evict_device
edge_evict_device_ARGS := +test=edge_evict_device
edge_evict_device_SEED := 413

TOP_TESTS += edge_evict_device_small
edge_evict_device_small_ARGS := +test=edge_evict_device
edge_evict_device_small_SEED := 414
edge_evict_device_small_LIST := dv/tb/tb_small.f

TOP_TESTS += edge_snoop
edge_snoop_ARGS := +test=edge_snoop
edge_snoop_SEED := 415

TOP_TESTS += edge_snoop_small
edge_snoop_small_ARGS := +test=edge_snoop
edge_snoop_small_SEED := 416
edge_snoop_small_LIST := dv/tb/tb_small.f

TOP_TESTS += edge_stream_snoop
edge_stream_snoop_ARGS := +test=edge_stream_snoop
edge_stream_snoop_SEED := 417

TOP_TESTS += edge_stream_snoop_small
edge_stream_snoop_small_ARGS := +test=edge_stream_snoop
edge_stream_snoop_small_SEED := 418
edge_stream_snoop_small_LIST := dv/tb/tb_small.f

TOP_TESTS += edge_flip
edge_flip_ARGS := +test=edge_flip
edge_flip_SEED := 419

TOP_TESTS += edge_flip_small
edge_flip_small_ARGS := +test=edge_flip
edge_flip_small_SEED := 420
edge_flip_small_LIST := dv/tb/tb_small.f

# two events swept against each other cycle by cycle: requests of one port around the fill of
# their sector, with and without the port's responses held, a new miss around the first MSHR entry
# to retire while the file is full, device-bias misses around a held read address channel, fills
# under full-line streaming, and bias flips around misses of their page
TOP_TESTS += order_fill_sweep
order_fill_sweep_ARGS := +test=order_fill_sweep
order_fill_sweep_SEED := 611

TOP_TESTS += order_hold_sweep
order_hold_sweep_ARGS := +test=order_hold_sweep
order_hold_sweep_SEED := 612

TOP_TESTS += order_mshr_sweep
order_mshr_sweep_ARGS := +test=order_mshr_sweep
order_mshr_sweep_SEED := 613

TOP_TESTS += order_ar_sweep
order_ar_sweep_ARGS := +test=order_ar_sweep
order_ar_sweep_SEED := 614

TOP_TESTS += order_stream_sweep
order_stream_sweep_ARGS := +test=order_stream_sweep
order_stream_sweep_SEED := 615

TOP_TESTS += order_flip_sweep
order_flip_sweep_ARGS := +test=order_flip_sweep
order_flip_sweep_SEED := 616

# long random mixes
TOP_TESTS += rand_long
rand_long_ARGS := +test=rand_long +cycles=60000
rand_long_SEED := 31
rand_long_TIMEOUT := 1200

TOP_TESTS += rand_share
rand_share_ARGS := +test=rand_share +cycles=50000
rand_share_SEED := 32

TOP_TESTS += rand_lines
rand_lines_ARGS := +test=rand_lines +cycles=50000
rand_lines_SEED := 33

TOP_TESTS += rand_long_2
rand_long_2_ARGS := +test=rand_long +cycles=50000
rand_long_2_SEED := 35

TOP_TESTS += rand_share_2
rand_share_2_ARGS := +test=rand_share +cycles=50000
rand_share_2_SEED := 36

TOP_TESTS += rand_slow_host
rand_slow_host_ARGS := +test=rand_long +cycles=50000 +rt=600 +third=30
rand_slow_host_SEED := 34

# performance targets of the specification
TOP_TESTS += perf_rd_hit
perf_rd_hit_ARGS := +test=perf_rd_hit
perf_rd_hit_SEED := 41

TOP_TESTS += perf_stream
perf_stream_ARGS := +test=perf_stream
perf_stream_SEED := 42

TOP_TESTS += perf_hit_latency
perf_hit_latency_ARGS := +test=perf_hit_latency
perf_hit_latency_SEED := 43

TOP_TESTS += perf_miss_host
perf_miss_host_ARGS := +test=perf_miss_host
perf_miss_host_SEED := 44

TOP_TESTS += perf_store_miss
perf_store_miss_ARGS := +test=perf_store_miss
perf_store_miss_SEED := 48

TOP_TESTS += perf_snoop_idle
perf_snoop_idle_ARGS := +test=perf_snoop_idle
perf_snoop_idle_SEED := 45

TOP_TESTS += perf_snoop_load
perf_snoop_load_ARGS := +test=perf_snoop_load
perf_snoop_load_SEED := 46

TOP_TESTS += perf_scatter
perf_scatter_ARGS := +test=perf_scatter
perf_scatter_SEED := 47
# the final snoops of every line the adds touched take most of the run
perf_scatter_TIMEOUT := 1200

# device memory, bias flips and device memory errors
TOP_TESTS += flip_misses
flip_misses_ARGS := +test=flip_misses
flip_misses_SEED := 51

TOP_TESTS += flip_host_wb
flip_host_wb_ARGS := +test=flip_host_wb
flip_host_wb_SEED := 52

TOP_TESTS += flip_device_owner
flip_device_owner_ARGS := +test=flip_device_owner
flip_device_owner_SEED := 53

TOP_TESTS += flip_device_data
flip_device_data_ARGS := +test=flip_device_data
flip_device_data_SEED := 54

TOP_TESTS += flip_race
flip_race_ARGS := +test=flip_race
flip_race_SEED := 55

TOP_TESTS += flip_refused
flip_refused_ARGS := +test=flip_refused
flip_refused_SEED := 56

TOP_TESTS += bias_init
bias_init_ARGS := +test=bias_init
bias_init_SEED := 57

TOP_TESTS += axi_err
axi_err_ARGS := +test=axi_err +cycles=12000
axi_err_SEED := 58

TOP_TESTS += rand_dev
rand_dev_ARGS := +test=rand_dev +cycles=20000
rand_dev_SEED := 59

TOP_TESTS += perf_miss_dev
perf_miss_dev_ARGS := +test=perf_miss_dev
perf_miss_dev_SEED := 60
perf_miss_dev_TIMEOUT := 1200

TOP_TESTS += perf_store_miss_dev
perf_store_miss_dev_ARGS := +test=perf_store_miss_dev
perf_store_miss_dev_SEED := 61
perf_store_miss_dev_TIMEOUT := 1200

# functional coverage
TOP_TESTS += axi_decerr
axi_decerr_ARGS := +test=axi_err +cycles=12000 +axi_decerr
axi_decerr_SEED := 81

TOP_TESTS += cov_snoop_evict
cov_snoop_evict_ARGS := +test=cov_snoop_evict +cycles=20000
cov_snoop_evict_SEED := 82

TOP_TESTS += cov_flip_storm
cov_flip_storm_ARGS := +test=cov_flip_storm +cycles=20000
cov_flip_storm_SEED := 83

TOP_TESTS += cov_device_snoop
cov_device_snoop_ARGS := +test=cov_device_snoop
cov_device_snoop_SEED := 84

# gate-level runs on the synthesized netlist, the random tests shortened
GLS_TESTS := smoke basic_rw rand_init
basic_rw_GLS_ARGS := +test=basic_rw +cycles=2000
rand_init_GLS_ARGS := +test=rand_long +cycles=2000

# bk_home on its standalone bench in dv/home; each test names its bench top, and its file list when it is not
# dv/home/tb.f
HOME_TESTS += home_smoke
home_smoke_TOP := tb_home
home_smoke_ARGS := +test=smoke
home_smoke_SEED := 101

HOME_TESTS += home_basic
home_basic_TOP := tb_home
home_basic_ARGS := +test=random +cycles=20000
home_basic_SEED := 102

HOME_TESTS += home_small
home_small_TOP := tb_home_small
home_small_ARGS := +test=small +cycles=20000
home_small_SEED := 103

# design review cases
HOME_TESTS += home_h1
home_h1_TOP := tb_home
home_h1_ARGS := +test=h1
home_h1_SEED := 111

HOME_TESTS += home_h2
home_h2_TOP := tb_home
home_h2_ARGS := +test=h2
home_h2_SEED := 112

HOME_TESTS += home_h3
home_h3_TOP := tb_home_small
home_h3_ARGS := +test=h3 +cycles=10000
home_h3_SEED := 113

HOME_TESTS += home_h4
home_h4_TOP := tb_home
home_h4_ARGS := +test=h4 +cycles=20000
home_h4_SEED := 114

HOME_TESTS += home_h5
home_h5_TOP := tb_home_small
home_h5_ARGS := +test=h5
home_h5_SEED := 115

# the reference model against legal and faulty sequences of its own
HOME_TESTS += home_ref_model
home_ref_model_TOP := tb_home_ref
home_ref_model_LIST := dv/home/ref.f

# counterexamples of the protocol model, every home_*.case file
HOME_TESTS += home_cases
home_cases_TOP := tb_home_small
home_cases_ARGS := +test=cases +root=$(CURDIR) +cases=$(shell ls $(CURDIR)/dv/tests/cases | grep '^home_.*\.case$$' | paste -sd, -)
home_cases_SEED := 116

# flips, errors and reset
HOME_TESTS += home_flip
home_flip_TOP := tb_home
home_flip_ARGS := +test=flip +cycles=20000
home_flip_SEED := 121

HOME_TESTS += home_errors
home_errors_TOP := tb_home
home_errors_ARGS := +test=errors
home_errors_SEED := 122

HOME_TESTS += home_reset
home_reset_TOP := tb_home
home_reset_ARGS := +test=reset
home_reset_SEED := 123

# performance targets of the specification
HOME_TESTS += home_latency
home_latency_TOP := tb_home
home_latency_ARGS := +test=latency
home_latency_SEED := 131

HOME_TESTS += home_perf_rd
home_perf_rd_TOP := tb_home
home_perf_rd_ARGS := +test=perf_rd +warmup=45000 +window=20000
home_perf_rd_SEED := 132

# the bench against its behavioural home, so a fault of the bench shows apart from the design's
HOME_TESTS += home_bench
home_bench_TOP := tb_home
home_bench_LIST := dv/home/fake.f
home_bench_ARGS := +test=random +cycles=20000
home_bench_SEED := 141

# the two cache instances of dv/tb with bk_home as the home of the window lines, and the same bench with
# the behavioural home
HOME_TESTS += home_system
home_system_TOP := tb_top
home_system_LIST := dv/home/system.f
home_system_C_FILES = $(TB_C_FILES)
home_system_ARGS := +test=home_system +cycles=6000 +timeout=22000
home_system_SEED := 151

HOME_TESTS += home_system_bench
home_system_bench_TOP := tb_top
home_system_bench_LIST := dv/home/system_fake.f
home_system_bench_C_FILES = $(TB_C_FILES)
home_system_bench_ARGS := +test=home_system +cycles=6000 +timeout=22000
home_system_bench_SEED := 152

# two agents flip the same pages, which software must not do; every request must still be answered
HOME_TESTS += home_flip_clash
home_flip_clash_TOP := tb_home
home_flip_clash_ARGS := +test=flip_clash +cycles=20000
home_flip_clash_SEED := 124

# write-backs, acknowledges and held response channels against the ordering and flow-control rules
HOME_TESTS += home_wb_owner_end
home_wb_owner_end_TOP := tb_home
home_wb_owner_end_ARGS := +test=wb_owner_end +offset_step=2 +gap_step=4 +max_cycles=400000
home_wb_owner_end_SEED := 161

HOME_TESTS += home_ack_txn_reuse
home_ack_txn_reuse_TOP := tb_home
home_ack_txn_reuse_ARGS := +test=ack_reuse +distance_step=4 +max_cycles=600000
home_ack_txn_reuse_SEED := 162

HOME_TESTS += home_rsp_ready_hold
home_rsp_ready_hold_TOP := tb_home
home_rsp_ready_hold_ARGS := +test=rsp_hold
home_rsp_ready_hold_SEED := 163

HOME_TESTS += home_snp_ready_hold
home_snp_ready_hold_TOP := tb_home
home_snp_ready_hold_ARGS := +test=snp_hold
home_snp_ready_hold_SEED := 164

# write-backs racing the owner's B and other agents' snoops with random delays, and random traffic
# on a few lines with four txns per agent
HOME_TESTS += home_wb_race
home_wb_race_TOP := tb_home
home_wb_race_ARGS := +test=wb_race +rounds=100
home_wb_race_SEED := 165

HOME_TESTS += home_race_random
home_race_random_TOP := tb_home
home_race_random_ARGS := +test=race_random +cycles=10000
home_race_random_SEED := 166

# one agent's held response channel with more read data owed than the data buffer holds
HOME_TESTS += home_slots_held
home_slots_held_TOP := tb_home
home_slots_held_ARGS := +test=slots_held
home_slots_held_SEED := 167

# flow control under a full transaction table, flit errors, and errors that arrive together
HOME_TESTS += home_ready_under_load
home_ready_under_load_TOP := tb_home
home_ready_under_load_ARGS := +test=ready_under_load +cycles=15000 +max_cycles=60000
home_ready_under_load_TIMEOUT := 1500
home_ready_under_load_SEED := 171

HOME_TESTS += home_release_error_ack
home_release_error_ack_TOP := tb_home
home_release_error_ack_ARGS := +test=release_answers
home_release_error_ack_SEED := 172

HOME_TESTS += home_snoop_inv_kept
home_snoop_inv_kept_TOP := tb_home
home_snoop_inv_kept_ARGS := +test=inv_kept
home_snoop_inv_kept_SEED := 173

HOME_TESTS += home_error_pairs
home_error_pairs_TOP := tb_home
home_error_pairs_ARGS := +test=error_pairs
home_error_pairs_SEED := 174

# other agents' messages while agents hold agt_rsp_ready with snoop or write-back data owed, or
# agt_snp_ready with snoops owed, against the budgets of an idle home
HOME_TESTS += home_snoop_data_held
home_snoop_data_held_TOP := tb_home
home_snoop_data_held_ARGS := +test=snoop_data_held
home_snoop_data_held_SEED := 181

HOME_TESTS += home_wb_data_held
home_wb_data_held_TOP := tb_home
home_wb_data_held_ARGS := +test=wb_data_held
home_wb_data_held_SEED := 182

HOME_TESTS += home_snoop_room_held
home_snoop_room_held_TOP := tb_home
home_snoop_room_held_ARGS := +test=snoop_room_held
home_snoop_room_held_SEED := 183

# one message that breaks two rules of the error table, recorded once
HOME_TESTS += home_error_once
home_error_once_TOP := tb_home
home_error_once_ARGS := +test=error_once
home_error_once_SEED := 184

# random traffic of every kind while random agents hold their response and snoop channels for
# thousands of cycles; the other agents' requests must keep their bound and the flow control rule
HOME_TESTS += home_held_random
home_held_random_TOP := tb_home
home_held_random_ARGS := +test=held_random +cycles=20000 +max_cycles=120000
home_held_random_SEED := 181

# operations meeting on one line or sector in consecutive cycles: pairs swept over offsets of -3 to 3
# cycles, and random traffic of every agent on four lines with flips of their page, also in the small
# configuration, whose eight transaction entries are fewer than the requests the agents keep open
HOME_TESTS += home_b2b_line
home_b2b_line_TOP := tb_home
home_b2b_line_ARGS := +test=b2b_line
home_b2b_line_SEED := 191

HOME_TESTS += home_b2b_random
home_b2b_random_TOP := tb_home
home_b2b_random_ARGS := +test=b2b_random +cycles=10000
home_b2b_random_SEED := 192

# the same rounds with the variants of each offset moved on by one, and the random test on another seed
HOME_TESTS += home_b2b_line_2
home_b2b_line_2_TOP := tb_home
home_b2b_line_2_ARGS := +test=b2b_line +first_pass=1
home_b2b_line_2_SEED := 291

HOME_TESTS += home_b2b_random_2
home_b2b_random_2_TOP := tb_home
home_b2b_random_2_ARGS := +test=b2b_random +cycles=10000
home_b2b_random_2_SEED := 292

HOME_TESTS += home_b2b_random_small
home_b2b_random_small_TOP := tb_home_small
home_b2b_random_small_ARGS := +test=b2b_random +cycles=10000
home_b2b_random_small_SEED := 193

# the small configuration at its limits: random traffic that keeps the tables and the data buffer full
# under random holds, and directed rounds that free the last entry or slot as another message takes it
HOME_TESTS += home_small_full
home_small_full_TOP := tb_home_small
home_small_full_ARGS := +test=small_full +cycles=40000 +max_cycles=200000
home_small_full_SEED := 191

HOME_TESTS += home_small_edges
home_small_edges_TOP := tb_home_small
home_small_edges_ARGS := +test=small_edges +max_cycles=200000
home_small_edges_SEED := 192

# R and B beats that repeat the id of a burst just completed, snoop responses with error set, and the
# address recorded for an acknowledge of sectors not granted
HOME_TESTS += home_axi_id_repeat
home_axi_id_repeat_TOP := tb_home
home_axi_id_repeat_ARGS := +test=axi_id_repeat +cycles=20000
home_axi_id_repeat_SEED := 401

HOME_TESTS += home_snp_err
home_snp_err_TOP := tb_home
home_snp_err_ARGS := +test=snp_err
home_snp_err_SEED := 402

HOME_TESTS += home_ack_err_addr
home_ack_err_addr_TOP := tb_home
home_ack_err_addr_ARGS := +test=ack_err_addr
home_ack_err_addr_SEED := 403

HOME_TESTS += home_ack_err_waiting
home_ack_err_waiting_TOP := tb_home
home_ack_err_waiting_ARGS := +test=ack_err_waiting
home_ack_err_waiting_SEED := 404

# a third agent's read of a line that nobody holds and its write-back while the other agents hold
# agt_rsp_ready and agt_snp_ready with snoops, reads and snoop data owed, against the completion
# bound counted with the held agents left out
HOME_TESTS += home_held_snp_room_small
home_held_snp_room_small_TOP := tb_home_small
home_held_snp_room_small_ARGS := +test=held_snp_room +max_cycles=1000000
home_held_snp_room_small_SEED := 381

HOME_TESTS += home_held_snp_room
home_held_snp_room_TOP := tb_home
home_held_snp_room_ARGS := +test=held_snp_room +max_cycles=2000000
home_held_snp_room_TIMEOUT := 1800
home_held_snp_room_SEED := 382

# requests of every kind under one txn for the sectors of one line, woken together, then random
# traffic of every agent on one more line than a filter set has ways
HOME_TESTS += home_txn_mix
home_txn_mix_TOP := tb_home
home_txn_mix_ARGS := +test=txn_mix +cycles=20000
home_txn_mix_SEED := 371

HOME_TESTS += home_txn_mix_small
home_txn_mix_small_TOP := tb_home_small
home_txn_mix_small_ARGS := +test=txn_mix +cycles=20000
home_txn_mix_small_SEED := 372
