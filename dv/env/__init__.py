"""Top-level testbench environment of the bridge"""
