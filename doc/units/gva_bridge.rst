gva_bridge
==========

The top connects the units of both sides and both directions, the crypto engines and the key store, and holds no logic of its own: besides connections, it only wires fields into its port structures (the nullify flag of each TX beat, and the NPH fields of each RX credit release). The few gates between the ports and the units sit in ``gva_bridge_glue``, so that the layout can take every cell of the design unit by unit. The key port goes to ``gva_keys``.

Instances
---------

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Role
   * - ``u_rx_parse_enclave``, ``u_rx_parse_host``
     - ``gva_rx_parse``
     - RX of side E and side H
   * - ``u_xlate_enclave``, ``u_xlate_host``
     - ``gva_xlate``
     - translation of each side's requests
   * - ``u_seal``
     - ``gva_seal``
     - outbound sealing stage (rx_parse(E) to tx_order(H)), inbound record stage (rx_parse(H) to tx_order(E)), quarantine, per-context counters and the seal-side registers
   * - ``u_keys``
     - ``gva_keys``
     - key port, key store, H and H squared, epochs, salts, counters, rollover, grace, zeroize and the key-side registers
   * - ``u_aes``
     - ``gva_aes_ctr``
     - AES-256 engine shared by the outbound stage, the inbound stage and key load
   * - ``u_ghash``
     - ``gva_ghash``
     - GHASH engine with the outbound and inbound-record clients; the sealed-read client is tied off
   * - ``u_read_outbound``
     - ``gva_read_dir``
     - reads from E to H: requests from rx_parse(E), completions from rx_parse(H)
   * - ``u_read_inbound``
     - ``gva_read_dir``
     - reads from H to E: requests from rx_parse(H), completions from rx_parse(E)
   * - ``u_tx_order_enclave``, ``u_tx_order_host``
     - ``gva_tx_order``
     - TX and interrupts of each side
   * - ``u_svc_enclave``, ``u_svc_host``
     - ``gva_svc``
     - BAR0 of each side; side E also holds the enclave-only controls
   * - ``u_copy``
     - ``gva_copy``
     - descriptor-ring copy engine of side E, an internal requester of rx_parse(E), both read paths and tx_order(E)
   * - ``u_glue``
     - ``gva_bridge_glue``
     - reset synchronizer, RX ports that open one cycle after reset, NPH credits of register reads added to the RX credit releases, and the sealed-path events of the key store and the sealing stages merged for svc(E)

Reset and RX ports
------------------

The reset input passes through ``gva_reset_sync`` (two stages) in ``gva_bridge_glue``, and the synchronized reset drives every unit. The internal ready terms are high while their stages sit in reset, so the glue opens the RX ports one cycle after reset ends: until then it holds both RX valids into rx_parse and both RX readies at the ports low. It adds one NPH credit to each side's RX credit release in a cycle in which svc returns the credit of a register read, beside the release of rx_parse.

Posted numbers
--------------

``rxp_pnum_next`` of rx_parse(E) is the stamp source of everything that leaves on H TX, and that of rx_parse(H) of everything that leaves on E TX. It is therefore wired to ``peer_pnum_next`` of rx_parse(H) and svc(H), and to ``completer_pnum_next`` of the inbound read path, and the same holds the other way round.

Event routing
-------------

Events are counted, and errors logged, on the side where the TLP entered.

.. list-table::
   :header-rows: 1

   * - Source
     - Counted on
   * - rx_parse(E), outbound posted stage, tx_order(H)
     - side E
   * - rx_parse(H), inbound posted stage, tx_order(E)
     - side H
   * - requester events of the outbound read path, completer events of the inbound read path
     - side E
   * - requester events of the inbound read path, completer events of the outbound read path
     - side H

The error log of side E takes rx_parse(E) and the completer error of the inbound read path, whose completions arrive on E RX. Side H takes rx_parse(H) and the completer error of the outbound read path.

Copy engine
-----------

``u_copy`` takes the forwarded register requests of svc(E) beside ``gva_keys`` and ``gva_seal`` and answers only its own range. Its spill writes and fill reads enter rx_parse(E) on the internal input, and refusals come back from there. Descriptor fetches and spill reads go to the inbound read path as its second requester, and their completions come back on that path's engine output. Fill completions come from the engine output of the outbound read path. The outbound stage reports the outcome of each spill record, tx_order(H) reports each engine metadata write sent or flushed, and fill and status writes enter tx_order(E) on its internal posted input. Engine reads of enclave memory carry ``rxp_pnum_next`` of rx_parse(H) as their stamp.

Posted stages
-------------

Plain posted TLPs and markers pass both stages of ``gva_seal`` in arrival order, two cycles after they enter when nothing is ahead of them. The sealing rules are in the unit notes of ``gva_seal_outbound`` and ``gva_seal_inbound``.

Ports that stay unused
----------------------

Side H's instance of ``gva_svc`` has no table ports and no controls, and side E's has no view port. These ports are tied off or left on wires named ``*_unused_*``, and the view port of xlate(E) is tied off. ``txo_pnum_done`` of both tx_order instances is not used at the top. The copy engine input of rx_parse(H), the engine request port of the outbound read path, the engine write input of tx_order(H), the metadata reports of tx_order(E) and the engine ports of svc(H) are tied off, because the engine sits on side E and its fill reads reach the outbound read path through rx_parse(E). The AES engine refuses both directions in a cycle in which ``gva_keys`` writes its key store (``keys_aes_hold``).

File lists
----------

``rtl/gva_bridge.f`` lists the shipped design: the package, the common blocks, each unit's own list, the glue and the top. ``rtl/gva_sim_models.f`` lists the macro models, which are for simulation only.
