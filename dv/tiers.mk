# Test tiers. TESTS holds every test and runs in make regress. TESTS_CI is the
# part that make test and CI run: every unit test in both builds, and the
# top-level tests of the small build, with the large build's tests named below.
# A test added to TESTS is in TESTS_CI unless it is a large-build copy of a
# top-level test that runs in both builds.

# TOP LEVEL, LARGE BUILD
# Entries of TOP_TESTS (test:seed) whose large-build copy stays in CI, each with
# the reason it needs the large build. Tests of TOP_TESTS_LARGE run in the
# large build only and all stay in CI.
TOP_CI_LARGE :=
# Targets of the large build, with four ports of 512-bit beats on eight banks.
# The idle read hit and idle snoop targets name no build, so they run in the
# small build in CI and in both in make regress.
TOP_CI_LARGE += devmem_read_bandwidth:1
TOP_CI_LARGE += flip_time:1
TOP_CI_LARGE += admission_device_misses_other_port:1
TOP_CI_LARGE += admission_device_misses_same_port:1
# One seed of each random mix, for four ports, eight banks and 16 ways under
# random traffic. The stalled mix with snoops and host memory traffic stands for
# the three such mixes, and the large-only seed of the stalled flip mix for the
# flip mixes. Seeds that end with the eviction drain run in the small build.
TOP_CI_LARGE += random_light:12
TOP_CI_LARGE += random_stall:21
TOP_CI_LARGE += random_harsh:3
TOP_CI_LARGE += random_stall_mixed:41
TOP_CI_LARGE += random_hot_bank:51
# Reset under traffic on four ports and eight banks
TOP_CI_LARGE += reset_mid_traffic:5

# TOP LEVEL, SMALL BUILD
# Entries of TOP_TESTS whose small-build copy runs in make regress only. Each is
# a further seed of a random mix that keeps another seed in CI. The light and
# stalled mixes keep seed 20, whose WRAP burst visits one line twice in the small
# build, and the harsh mix keeps its seed with the eviction drain. As in the large
# build, the stalled mix with snoops and host memory traffic stands for the three
# such mixes, and the stalled flip mix, with the eviction drain, for the flip mixes.
TOP_REGRESS_SMALL := random_light:11 random_light:12 random_stall:21 random_stall:22 random_harsh:3 \
  random_light_mixed:32 random_stall_mixed:42 random_harsh_mixed:7
TOP_REGRESS_SMALL += random_light_mixed:31 random_harsh_mixed:5 random_harsh_flips:33

# TIERS
top_entry_name = $(call top_test_name,$(word 1,$(subst :, ,$(1))),$(word 2,$(subst :, ,$(1))),$(2))

REGRESS_ONLY = $(foreach entry,$(filter-out $(TOP_CI_LARGE),$(TOP_TESTS)),$(call top_entry_name,$(entry),large)) \
  $(foreach entry,$(TOP_REGRESS_SMALL),$(call top_entry_name,$(entry),small))
TESTS_CI = $(filter-out $(REGRESS_ONLY),$(TESTS))

# Every entry must name a test of TOP_TESTS, so that a renamed test does not
# leave CI without notice. make test and make regress stop on one that does not.
TIER_UNKNOWN = $(filter-out $(TOP_TESTS),$(TOP_CI_LARGE) $(TOP_REGRESS_SMALL))
TIER_CHECK = $(if $(TIER_UNKNOWN),$(error tier lists name entries that are not in TOP_TESTS: $(TIER_UNKNOWN)))

.PHONY: print-tiers
print-tiers:
	@echo "all $(words $(TESTS)), CI $(words $(TESTS_CI)), regress only $(words $(filter $(REGRESS_ONLY),$(TESTS)))"
