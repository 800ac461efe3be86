# Unit testbenches of the egress arbiter and the local completion queue

.PHONY: all tx_arb lcq sim-test

all:
	status=0; \
	$(MAKE) -f sim.mk UNIT=tx_arb || status=1; \
	$(MAKE) -f sim.mk UNIT=lcq || status=1; \
	exit $$status

tx_arb lcq:
	$(MAKE) -f sim.mk UNIT=$@

# Both on the simulator of the make include
sim-test:
	status=0; \
	$(MAKE) -f sim.mk sim-test UNIT=tx_arb || status=1; \
	$(MAKE) -f sim.mk sim-test UNIT=lcq || status=1; \
	exit $$status
