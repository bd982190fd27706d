#!/usr/bin/env bash
# Verilator runtime objects go through ccache, so that the coverage builds compile them once.
# The generated model differs in every build, and ccache would only add its hashing to it.
for arg in "$@"; do
  case $arg in
    */verilated*.cpp) exec ccache "$@" ;;
  esac
done
exec "$@"
