# Every proof job as one check, so that CI can run them all
FORMAL_CHECKS := $(patsubst dv/formal/%.sby,formal-%,$(sort $(wildcard dv/formal/*.sby)))
