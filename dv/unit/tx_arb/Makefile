# Unit testbenches of the egress arbiter and the local completion queue

.PHONY: all tx_arb lcq

all:
	status=0; \
	$(MAKE) -f sim.mk UNIT=tx_arb || status=1; \
	$(MAKE) -f sim.mk UNIT=lcq || status=1; \
	exit $$status

tx_arb lcq:
	$(MAKE) -f sim.mk UNIT=$@
