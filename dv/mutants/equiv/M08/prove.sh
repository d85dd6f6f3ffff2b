#!/usr/bin/env bash
# M08 is proved by a Yosys equivalence run with the flush tables behind a wrapper
exec bash formal/m08/run.sh
