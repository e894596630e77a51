Memories and synthesis
======================

Every RAM in the design is a wrapper (``pgh_ram_1p`` or ``pgh_ram_1r1w``) around a storage
array (``pgh_ram_array_1p`` or ``pgh_ram_array_1r1w``). The array holds the stored word,
data and SECDED check bits together. In simulation and in every lint and elaboration run
the array is a plain register array. When you define ``PGH_SRAM_MACROS``, an array of
more than 4,096 bits is built from IHP SG13G2 SRAM macros instead, and smaller arrays
stay as flip-flops. ``make synth`` defines it. The macros are read from
``$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram`` and are never copied into the repository.

Macro tiling
------------

The array picks one macro type and tiles it in width and depth. Columns of macros share
the address and cover the word, with the top bits of the last column unused. Rows of
macros split the address, and a registered row select picks the read data of the row
that was read. Among the types in the table below, the array takes the tiling of least
total macro area, as given by the slow-corner Liberty of each macro.

.. list-table:: Macro types used for tiling
   :header-rows: 1

   * - Ports
     - Types (words x bits)
   * - One port (``pgh_ram_array_1p``)
     - 64x64, 256x48, 256x64, 512x16, 512x32, 512x64, 1024x32, 1024x64, 2048x64
   * - Two ports (``pgh_ram_array_1r1w``)
     - 64x32, 256x16, 256x32, 512x16, 512x32, 1024x32

Every macro has ``A_DLY`` (and ``B_DLY``) tied high and its BIST inputs tied off. A
two-port array writes on port A and reads on port B, so that both ports run in every
cycle.

The two-port macros have no collision handling. A read of the word that port A writes in
the same cycle returns undefined data. Because the wrapper promises the old word on a
collision (and the scrubber reads while your writes go on), the array holds every write
in a register for one cycle before it reaches the macros. A read of the held address is
answered from that register. This costs two words of flip-flops and one address per
two-port array, and it adds one multiplexer after the macro output.

Simulation models
-----------------

``dv/sram/pgh_sram_models.sv`` contains behavioural models of the macro types above, with
the port names of the PDK. They write through on a one-port write with read enabled, as
the datasheet gives, return ``X`` on a two-port collision and flag a macro whose delay
input is not tied high or whose BIST is enabled. ``tb_pgh_ram_macros`` (part of
``make test-common``) runs random reads and writes, with collisions on the two-port
arrays, against a reference copy for four shapes that cover several columns, several
rows and padded columns.

You can run any unit test on the macros by adding the define and the models to the
Verilator flags, for example::

    make test-ldpc BUILD=build/macro_ldpc VERILATOR_FLAGS="--binary --timing --assert \
      -Wall -Wno-fatal -O2 -j 2 -Irtl +define+PGH_SRAM_MACROS dv/sram/pgh_sram_models.sv"

Note that testbenches that flip stored bits through ``u_array.words_q`` reach nothing in
this build, so their memory error cases fail there.
