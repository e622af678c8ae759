#!/usr/bin/env bash
# Exits 0 when the simulator is installed
command -v poppy > /dev/null || { echo "simulator not found on PATH"; exit 1; }
