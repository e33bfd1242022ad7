# Top-level testbench on the reduced build
ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
BUILD ?= $(ROOT)/build/tb_reduced

.PHONY: build run clean

build run clean:
	$(MAKE) -C $(ROOT)/dv/tb $@ BUILD=$(BUILD) FILELIST=rtl/rft_reduced.f LIST=$(ROOT)/dv/tests/cases/reduced.list
