Dentex-PP
=========

Dentex-PP is a programmable packet-processing pipeline for two 100G Ethernet
channels on 512-bit AXI4-Stream. It has a six-engine table-driven parser, a
2,048-bit packet header vector, eight match-action stages (four in the
egress build) and a rewriting deparser, and it runs at 320 MHz on ASAP7.
Its parse graph, keys, actions and tables load at run time and can change
under full traffic.

Contents
--------

* `Specification <spec.rst>`_: units, rules and formats.
* `Interface <interface.rst>`_: ports, sidebands, configuration words,
  tokens and requests that meet.
* `Registers <registers.rst>`_: the AXI4-Lite register map.
* `Design review <design_review.rst>`_: faults found in review and their
  fixes.
* `Synthesis and timing <synthesis.rst>`_: the unit flow, its constraints
  and its results.
