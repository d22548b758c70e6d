Capraia-TMU interface specification
===================================

Capraia-TMU samples textures for a shader cluster. A request carries one 2x2 pixel quad, the block filters each of its four lanes and returns one response per request, in request order. Texels, texture descriptors and sampler descriptors are read from memory through an AXI4 read master, and software programs the block through an APB4 register slave. This document is the reference for everything visible at those ports. Every rule that a reference model needs is given here once.

The block has one clock and one reset. All ports are synchronous to the rising edge of ``clk`` (400 MHz).

Ports
-----

Clock, reset, request and response
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per-lane fields are packed with lane ``l`` at bits ``[32l +: 32]`` (fp32) or ``[64l +: 64]`` (results). Lane 0 is the top-left pixel of the quad, lane 1 top right, lane 2 bottom left and lane 3 bottom right.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - clk
     - 1
     - in
     - clock
   * - rst_n
     - 1
     - in
     - reset, active low, asynchronous assertion
   * - req_valid
     - 1
     - in
     - request valid
   * - req_ready
     - 1
     - out
     - request ready
   * - req_u, req_v
     - 128
     - in
     - texture coordinates per lane, fp32, normalised (1.0 spans the texture)
   * - req_r
     - 128
     - in
     - array layer per lane, fp32 (z of the direction for cube maps)
   * - req_deriv_explicit
     - 1
     - in
     - use the explicit derivatives below instead of the quad differences
   * - req_dudx, req_dvdx, req_drdx
     - 128
     - in
     - explicit d/dx per lane, fp32, normalised units
   * - req_dudy, req_dvdy, req_drdy
     - 128
     - in
     - explicit d/dy per lane, fp32
   * - req_lod_explicit
     - 1
     - in
     - ``req_lod`` is the LOD itself rather than a bias
   * - req_lod
     - 16
     - in
     - LOD bias or explicit LOD, fp16
   * - req_tex
     - 8
     - in
     - texture descriptor index
   * - req_smp
     - 8
     - in
     - sampler descriptor index
   * - req_ref
     - 128
     - in
     - shadow reference per lane, fp32 (depth compare)
   * - req_tag
     - 12
     - in
     - tag returned with the response
   * - resp_valid
     - 1
     - out
     - response valid
   * - resp_ready
     - 1
     - in
     - response ready
   * - resp_data
     - 256
     - out
     - four RGBA results, lane ``l`` at ``[64l +: 64]``
   * - resp_tag
     - 12
     - out
     - tag of the request
   * - resp_error
     - 1
     - out
     - the request failed, ``resp_data`` is zero

Both channels use a valid and ready handshake. A transfer happens at a rising edge at which valid and ready are both high. ``req_valid`` may be raised at any time and the request fields must be held until the transfer. ``resp_valid`` and the response fields stay stable until the transfer. The block accepts one request per cycle when it has room. It holds up to 192 quads, and fewer when quads of several probe cycles wait behind a stalled response port. A result lane holds four fp16 channels, R in bits 15:0, G in 31:16, B in 47:32 and A in 63:48.

AXI4 read master
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - m_axi_arid
     - 7
     - out
     - read ID
   * - m_axi_araddr
     - 40
     - out
     - byte address
   * - m_axi_arlen
     - 8
     - out
     - beats minus one (1 for a line or a texture descriptor, 0 for a sampler descriptor)
   * - m_axi_arsize
     - 3
     - out
     - always 5 (32 bytes)
   * - m_axi_arburst
     - 2
     - out
     - always INCR
   * - m_axi_arlock
     - 1
     - out
     - always 0
   * - m_axi_arcache
     - 4
     - out
     - always 4'b0010
   * - m_axi_arprot
     - 3
     - out
     - always 3'b000
   * - m_axi_arvalid
     - 1
     - out
     - address valid
   * - m_axi_arready
     - 1
     - in
     - address ready
   * - m_axi_rid
     - 7
     - in
     - read ID
   * - m_axi_rdata
     - 256
     - in
     - read data
   * - m_axi_rresp
     - 2
     - in
     - response, SLVERR and DECERR are errors
   * - m_axi_rlast
     - 1
     - in
     - last beat
   * - m_axi_rvalid
     - 1
     - in
     - read data valid
   * - m_axi_rready
     - 1
     - out
     - read data ready, always high out of reset

.. list-table::
   :header-rows: 1

   * - IDs
     - Reads
     - Bytes
     - Beats
   * - 0 to 95
     - texel line fills, one ID per fill tracker
     - 64
     - 2
   * - 96 to 111
     - texture descriptor reads, one ID per texture read slot (slot = ID - 96)
     - 64
     - 2
   * - 112 to 127
     - sampler descriptor reads, one ID per sampler read slot (slot = ID - 112)
     - 32
     - 1

At most one read is outstanding per ID, so all 128 IDs can be outstanding at once. Descriptor reads take priority over fills on the AR channel. A descriptor read that becomes due while fills wait is issued ahead of all of them, behind only earlier descriptor reads and the address already offered on AR, which stays until it is taken. The order of descriptor reads among themselves, and which free slot a read takes, are not specified. Reads with different IDs may complete in any order and their beats may interleave. The first beat of a burst carries the lower 32 bytes. ``m_axi_rresp`` values OKAY and EXOKAY are treated alike.

APB4 slave
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - s_apb_psel
     - 1
     - in
     - select
   * - s_apb_penable
     - 1
     - in
     - enable (access phase)
   * - s_apb_pwrite
     - 1
     - in
     - write
   * - s_apb_paddr
     - 12
     - in
     - byte address
   * - s_apb_pwdata
     - 32
     - in
     - write data
   * - s_apb_pstrb
     - 4
     - in
     - write strobes
   * - s_apb_pprot
     - 3
     - in
     - protection, ignored
   * - s_apb_prdata
     - 32
     - out
     - read data
   * - s_apb_pready
     - 1
     - out
     - ready, always high out of reset
   * - s_apb_pslverr
     - 1
     - out
     - the access was refused

Every access completes in its first access cycle. Read data is the value that the register holds just before the edge that ends the setup phase. A refused access has no effect and reads as zero.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x43505401
     - identification
   * - 0x004
     - TEX_BASE
     - RW
     - 0x00000000
     - address bits 39:8 of the texture descriptor table
   * - 0x008
     - SMP_BASE
     - RW
     - 0x00000000
     - address bits 39:8 of the sampler descriptor table
   * - 0x00C
     - INVALIDATE
     - WO
     - (reads 0)
     - bit 0 texture descriptors, bit 1 sampler descriptors, bit 2 texels
   * - 0x010
     - STATUS
     - RO
     - 0x00000000
     - [7:0] quad slots in use, [8] busy (slots in use not zero). A quad holds a slot from the edge at which its request transfers until the edge at which its response transfers.
   * - 0x014
     - ERROR
     - W1C
     - 0x00000000
     - sticky: [0] texture descriptor read error, [1] sampler descriptor read error, [2] texture descriptor invalid, [3] sampler descriptor invalid, [4] texel fill error
   * - 0x020 + 4k
     - PARAMk
     - RW
     - see below
     - parameter set k (k = 0 to 3)

Each parameter set is one register: lengthFactor in bits 9:0, blurFactor in bits 19:10 and aliasFactor in bits 29:20, each unsigned with 8 fraction bits, and the probe-count rule in bit 31 (0 rounds to nearest with widening as in Section 3.1 of "Feline: Fast Elliptical Lines for Anisotropic Texture Mapping", 1 is the ceiling form of Section 3.3). Bit 30 is reserved and reads as zero. PARAM0 resets to the high-quality preset of that paper (0x9264A4F8: 248, 297, 294, ceiling rule), PARAM1 to its high-efficiency preset (0x95C534F8: 248, 333, 348, ceiling rule), and PARAM2 and PARAM3 to 0x10040100 (all factors 1.0, round-to-nearest rule).

An access is refused with PSLVERR when its address is unmapped (including an address whose bits 1:0 are not zero), when it writes a read-only register, when a write has strobes other than 4'b1111, or when a PARAM write has a zero lengthFactor, blurFactor or aliasFactor. Bits of INVALIDATE above bit 2 are ignored. An error event in the same cycle as a write-one-to-clear of its ERROR bit leaves the bit set.

Each table base and each parameter set is a single 32-bit register, so the block never uses a half-written base or set. A table base must be 256-byte aligned. Changing a base does not invalidate the descriptor caches: software writes the base and then invalidates.

Descriptors
-----------

Descriptors are little-endian bit images in memory. A texture descriptor is 64 bytes at ``TEX_BASE * 256 + req_tex * 64``. A sampler descriptor is 32 bytes at ``SMP_BASE * 256 + req_smp * 32``.

Texture descriptor
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - base address bits 39:8 (level 0 of layer 0)
   * - 45:32
     - width minus one
   * - 61:48
     - height minus one
   * - 63
     - valid
   * - 68:64
     - format: 0 RGBA8 unorm, 1 RGBA8 snorm, 2 RGBA8 sRGB, 3 RGB10A2, 4 RG16, 5 RGBA16F, 6 R32F, 7 BC1, 8 BC3, 9 BC4, 10 BC5
   * - 73:72
     - type: 0 2D, 1 2D array, 2 cube map
   * - 79:76
     - level count (1 to 15)
   * - 90:80
     - layer count minus one
   * - 127:96
     - layer stride in 256-byte units
   * - 151:128
     - byte offset of level 1 from the base, in 256-byte units
   * - ...
     - level k (k = 1 to 14) at bits 128 + 24(k - 1) and up, 24 bits each
   * - 511:464
     - reserved

Sampler descriptor
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 2:0
     - filter: 0 point, 1 bilinear, 2 trilinear, 3 anisotropic
   * - 4:3
     - probe filter: 0 bilinear, 1 Gaussian
   * - 11:8
     - maxProbes minus one
   * - 13:12
     - parameter set
   * - 18:16
     - wrap u: 0 repeat, 1 mirror, 2 clamp to edge, 3 clamp to border
   * - 22:20
     - wrap v, coded as wrap u
   * - 24
     - depth compare enable
   * - 27:25
     - compare function: 0 never, 1 less, 2 equal, 3 less or equal, 4 greater, 5 not equal, 6 greater or equal, 7 always (reference compared with the texel)
   * - 31
     - valid
   * - 44:32
     - LOD bias, signed with 8 fraction bits
   * - 59:48
     - minimum LOD, unsigned with 8 fraction bits
   * - 75:64
     - maximum LOD, unsigned with 8 fraction bits
   * - 255:128
     - border colour, four fp32 (R from bit 128, then G, B, A)

Other bits are reserved and must be zero. Point and bilinear filtering read the nearest mip level, trilinear blends two levels, and anisotropic filtering places up to maxProbes trilinear probes along the major axis.

Descriptor checks
~~~~~~~~~~~~~~~~~

A quad becomes an error quad when its texture descriptor has the valid bit clear, a format code above 10, type 3, a level count of 0 or above floor(log2(max(width, height))) + 1, or is a cube map whose width differs from its height or whose layer count is not 6. It also becomes an error quad when its sampler descriptor has the valid bit clear, a filter code above 3, a probe filter code above 1, or a wrap code above 3. The checks run on every use, including uses that hit in the descriptor caches.

Descriptor caches
~~~~~~~~~~~~~~~~~

The block holds 64 texture descriptors and 64 sampler descriptors. Each cache is fully associative on the 8-bit index, so any 64 indices of one kind can be held at once. Accepted quads wait in a request queue of 16 quads, which a quad occupies from its request handshake until it leaves the descriptor stage. Quads leave the descriptor stage in request order, one per cycle, each once both its descriptors are present, so while the oldest quad waits for a descriptor read the block accepts at most 15 requests behind it.

Each quad is looked up in request order, its texture index in the texture cache and its sampler index in the sampler cache, ahead of the oldest quad, and the look-up of a quad does not wait for the reads of the quads before it. The two kinds are looked up alike but separately. A look-up of index i has one of three outcomes:

.. list-table::
   :header-rows: 1

   * - Look-up finds
     - Outcome
   * - i held
     - hit, no read
   * - i being read for an earlier quad
     - the quad is merged onto that read and uses its descriptor, no read
   * - neither
     - miss, one read of i at ``TEX_BASE * 256 + i * 64`` (or ``SMP_BASE * 256 + i * 32``) on a free read slot of that kind

A miss needs a free read slot of its kind (16 per kind). While none is free, the look-up of that quad and of every later quad waits. A slot is freed when the quad that issued its read leaves the descriptor stage. An index whose read completed without error stays held until it is replaced or invalidated, and a held index is never read again.

A miss replaces an entry only when all 64 entries of its kind hold an index, held or being read. Which entry is then replaced is not specified, except that it is never the entry that holds the index of that kind used by the previous quad in request order. Reads therefore follow exactly from the sequence of indices while at most 64 distinct indices of a kind have been used since the last reset, invalidate of that kind, or failed read of that kind. Each of them is read once, at its first use.

A read that returns SLVERR or DECERR on any beat fails. The quad that issued it and every quad merged onto it get an error response, the index is not held afterwards, and a later look-up of it misses and reads it again. The Ordering section states which quads are merged onto a failed read and what an invalidate does to quads in flight.

Texture memory layout
---------------------

Each level of each layer is stored in 4x4 tiles of elements. An element is a texel, or a 4x4 block for the BC formats. Its size E is 4 bytes for the RGBA8 formats, RGB10A2, RG16 and R32F, 8 bytes for RGBA16F, BC1 and BC4, and 16 bytes for BC3 and BC5.

Level L of layer ``layer`` starts at byte ``base * 256 + offset[L] * 256 + layer * stride * 256``, where ``offset[0]`` is zero. Its size is ``W_L = max(1, width >> L)`` by ``H_L = max(1, height >> L)`` texels. For texel (x, y) the element coordinates are ex = x and ey = y, or ex = x >> 2 and ey = y >> 2 for BC formats, and the level is EW_L = W_L (or ceil(W_L / 4)) elements wide. Tiles are stored row by row, ceil(EW_L / 4) tiles per row, each 16E bytes. The element's byte address is the level start plus ``((ey >> 2) * ceil(EW_L / 4) + (ex >> 2)) * 16E`` plus its offset in the tile:

.. list-table::
   :header-rows: 1

   * - E
     - Offset in the tile
   * - 4
     - (ey & 3) * 16 + (ex & 3) * 4
   * - 8
     - (ey & 3) * 32 + (ex & 3) * 8
   * - 16
     - (ey[1] * 2 + ex[1]) * 64 + (ey[0] * 2 + ex[0]) * 16

Addresses wrap modulo 2^40. Channels are little endian: RGBA8 holds R in bits 7:0 up to A in bits 31:24, RGB10A2 holds R in bits 9:0, G in 19:10, B in 29:20 and A in 31:30, RG16 holds R in bits 15:0 and G in 31:16, and RGBA16F holds R, G, B, A as fp16 from bit 0.

Sampling
--------

The block computes each result exactly as below. Fixed-point values are written as integers with 8 fraction bits (s.8, two's complement) unless stated otherwise. fp32 inputs that are subnormal are read as zero of the same sign.

Derivatives
~~~~~~~~~~~

Without ``req_deriv_explicit`` the derivatives are the fine differences within the quad. For each coordinate c in u, v and r, d/dx of lanes 0 and 1 is c1 - c0 and of lanes 2 and 3 is c3 - c2, and d/dy of lanes 0 and 2 is c2 - c0 and of lanes 1 and 3 is c3 - c1. The subtraction is binary32 with round to nearest even, a subnormal result is flushed to zero of the sign of the exact result, and every NaN result is 0x7FC00000. With ``req_deriv_explicit`` the explicit derivatives are used as given.

Level of detail
~~~~~~~~~~~~~~~

For point, bilinear and trilinear filtering the LOD is the log2 of the longer derivative vector in texels. With ``W`` and ``H`` the level 0 size:

1. The texel-space magnitudes are ax = \|du/dx\| * W, bx = \|dv/dx\| * H for the x vector and ay = \|du/dy\| * W, by = \|dv/dy\| * H for the y vector, each the exact product.
2. Each magnitude s is reduced to a setup value (e, m) with a 12-bit mantissa. It is zero when the fp32 input is zero, subnormal or NaN. It is (63, 4095) when the input is infinite or s >= 2^64. Otherwise e = floor(log2 s) and m = floor(s * 2^(11 - e)), so 2048 <= m <= 4095.
3. For a vector with parts P and Q the length is zero when both are zero. Otherwise A is the larger part (by e, then m) and B the smaller, b = mB >> (eA - eB) when B is not zero and eA - eB < 12 and b = 0 otherwise, and L = 128 mA + 20 b when 8b < 3 mA, else L = 109 mA + 70 b. The length is L * 2^(eA - 18). This is the two-part linear approximation of Section 3.2 of "Feline: Fast Elliptical Lines for Anisotropic Texture Mapping" (a + 5b/32 below b = 3a/8, else 109a/128 + 35b/64). The approximation alone lies within -1.116% and +1.2134% of the true length. With the truncations of steps 2 and 3, the length of two parts P and Q of step 1, neither of them saturated and a NaN part taken as zero, lies within -1.2% and +1.2134% of sqrt(P^2 + Q^2).
4. The log2 of a non-zero length is (eA - 18 + p) * 256 + LOG2[f] in s.8, where p = 19 when L >= 2^19 and 18 otherwise, f = (L >> (p - 8)) & 255, and LOG2[i] = floor(256 * log2(1 + i / 256) + 0.5).
5. lod_raw is the larger log2 of the two vectors. A zero vector counts as minus infinity, and lod_raw is -8192 when both are zero. lod_raw is saturated to [-8192, 8191].
6. ``req_lod`` is converted to s.8 by truncation toward zero and saturated to [-8192, 8191]. NaN converts to 0 and infinities saturate. The sampler bias is sign-extended.
7. lod is req_lod + bias with ``req_lod_explicit``, and lod_raw + req_lod + bias without, saturated to [-8192, 8191].
8. lod_c = min(max(lod, min LOD), min(max LOD, (levels - 1) * 256)).
9. Point and bilinear filtering use level (lod_c + 128) >> 8 with blend fraction 0. Trilinear filtering uses level lod_c >> 8 and blend fraction lod_c & 255.


Anisotropic filtering
~~~~~~~~~~~~~~~~~~~~~

An anisotropic lane is filtered by Simple Feline as Sections 3.1 to 3.3 of "Feline: Fast Elliptical Lines for Anisotropic Texture Mapping" describe it. The lane gets N trilinear probes (1 <= N <= maxProbes) on a line along the major axis of its footprint, spaced by a stepping vector and weighted by a Gaussian weight table. The parts of the setup carry 12-bit mantissas (24-bit ones for the diagonal sums) and the radii 9-bit ones, and only the centre and the step are fp32. Every value below is an integer unless stated. A right shift truncates toward minus infinity, and ``round(x)`` means floor(x + 1/2).

A radius is a pair (E, R) with 256 <= R <= 511 and the value R * 2^(E - 8). E(X) and R(X) are the fields of a radius X, and radii are compared by E and then by R. ONE is (0, 256), one texel. The log2 of a radius in s.8 is 256 E + LOG2[R - 256], with LOG2 as in the LOD section. The parameter set named by the sampler gives lf (lengthFactor), bf (blurFactor) and af (aliasFactor), each an integer from 1 to 1023 whose value is that integer / 256, and the rule bit. P is maxProbes (sampler field plus one). For a factor f, t_f = floor(log2 f), M_f = floor(f * 2^(8 - t_f)) and log_f = 256 (t_f - 8) + LOG2[M_f - 256].

The tables are defined for N from 1 to 16 and j from 0 to 255:

.. list-table::
   :header-rows: 1

   * - Table
     - Definition
   * - RCP[j]
     - round(2^18 / (256 + j)), 513 to 1024
   * - TW[N]
     - round(2^17 / (N + 1)), which is 2 / (N + 1) with 16 fraction bits
   * - INV[N]
     - round(2^12 / (N - 1)) for N >= 2, INV[1] = 0
   * - LTW[N]
     - round(256 * log2(2 / (N + 1))), zero or negative

Setup
^^^^^

1. The parts ax, bx, ay and by are formed and reduced to setup values (e, m) as in steps 1 and 2 of the LOD section. Each non-zero part also carries the sign bit of its fp32 derivative and a wide mantissa w = floor(s * 2^(23 - e)), with 2^23 <= w < 2^24, or w = 2^24 - 1 for a saturated part, so m = w >> 12.
2. The diagonal parts are us = ax + ay, vs = bx + by, ud = ax - ay and vd = bx - by, each a signed sum of two parts, formed from their wide mantissas and reduced to a setup value. For a difference the sign of the second operand is inverted first. When both operands are zero the result is zero, and when one is zero the result is the other. Otherwise A is the operand with the larger (e, w) (the first operand on a tie) and B the other, b = wB >> (eA - eB) when eA - eB < 24 and b = 0 otherwise, and s = wA + b when the signs are equal and s = wA - b when they differ. The result is zero when s = 0. When s >= 2^24 it is (eA + 1, s >> 13), or (63, 4095) when eA + 1 > 63. Otherwise it is (eA - k, (s << k) >> 12) with k = 23 - floor(log2 s), or zero when eA - k < -126. The result has the sign of A. Unless an operand or the result saturates, or the result becomes zero by its exponent, a diagonal part differs from the exact signed sum S of its two parts of step 1 by less than 2^-11 |S| plus 2^-21 of the larger part.
3. The vectors x = (ax, bx), y = (ay, by), s = (us, vs) and d = (ud, vd) get their lengths (eA, L) by step 3 of the LOD section, with the signs ignored. A non-zero length becomes the radius (eA - 18 + p, L >> (p - 8)), where p = 19 when L >= 2^19 and 18 otherwise. A zero vector has no radius and compares below every radius. The lengths of x and y meet the bound of step 3 of the LOD section. The lengths of s and d, when no part and no diagonal part is saturated and no diagonal part becomes zero by its exponent, meet it with each limit widened by the fraction 2^-20 G / T, where T is the true length of the vector and G the largest of ax, bx, ay and by. A diagonal part becomes zero by its exponent only when its exact value is below 2^-126 texels, and a diagonal part whose exact value is below one texel is never formed above one texel. A vector shorter than ONE therefore gives the minor radius ONE in step 5, as a zero vector does, and in a longer vector the lost part is far inside the bound. A radius keeps a 9-bit mantissa, so it lies up to 2^-8 of itself further below the length.
4. The major vector is x when its radius is at least that of y, and y otherwise. Its components (cu, cv) are the fp32 derivatives (du/dx, dv/dx) or (du/dy, dv/dy) of the lane as used by the LOD section. M0 is the larger of its radius and ONE.
5. The minor radius m is the smallest of the radii of x, y, s and d, raised to ONE when it is smaller or when any of the four vectors is zero.
6. lengthFactor is applied. With Q = R(M0) * lf and t = floor(log2 Q), MLF = (E(M0) + t - 16, Q >> (t - 8)). The major radius M is MLF when MLF > m and m otherwise.
7. The ratio M / m is formed with 10 fraction bits. When M equals m it is 1024. Otherwise, with dE = E(M) - E(m), it is 2^17 - 1 when dE >= 8 and min(2^17 - 1, (R(M) * RCP[R(m) - 256] * 2^dE) >> 8) otherwise. The ratio is called Z below. Z >= 1024 always, and fProbes = Z / 512 - 1.

Probe count
^^^^^^^^^^^

8. With rule bit 0 (round to nearest, Section 3.1), X = 2Z - 512, n0 = X >> 10 and iProbes = min(n0, P). The lane is widened when n0 > P or (X & 1023) > 512, which is when iProbes < fProbes.
9. With rule bit 1 (ceiling form, Section 3.3), c is the number of k from 1 to 17 with k * bf * af < 128 Z, iProbes = min(max(c, 1), P), and the lane is clamped when c > P. Note that c = min(17, ceiling(2 (Z / 1024) / (blurFactor * aliasFactor)) - 1), the iProbes of Section 3.3 before its clamps, and that a set whose factors give c = 0 still gets one probe.

Level of detail
^^^^^^^^^^^^^^^

10. With LM and Lm the log2 of M and m, the log2 of the widened minor radius is:

    * rule 0, widened: LM + LTW[iProbes];
    * rule 0, not widened: Lm;
    * rule 1, clamped: LM + LTW[iProbes] - log_af;
    * rule 1, not clamped: min(LM + LTW[iProbes], Lm + log_bf).

11. lod_raw is this value saturated to [-8192, 8191]. Steps 6 to 8 of the LOD section then give lod and lod_c, and the lane uses level lod_c >> 8 with blend fraction lod_c & 255, as trilinear filtering does.
12. The lane's probe count N is 1 when lod >= 256 * floor(log2(max(W, H))), the 1x1 level, and iProbes otherwise. The clamp to the last stored level in step 8 of the LOD section is separate and keeps N.

Stepping vector
^^^^^^^^^^^^^^^

13. With RA = RCP[R(M) - 256] and dE = E(M) - E(m), r0 = (R(m) * RA) >> (2 + dE) and rb = (R(m) * bf * RA) >> (10 + dE). These are m / M and bf * m / M with 16 fraction bits.
14. The ratio r of the widened minor radius to M, with 16 fraction bits, is:

    * rule 0, widened: TW[iProbes];
    * rule 0, not widened: r0;
    * rule 1, clamped: (TW[P] * RCP[M_af - 256]) >> (2 + t_af);
    * rule 1, not clamped: min(TW[iProbes], rb).

15. The step factor is K = (lf * INV[iProbes] * max(0, 65536 - r)) >> 22, an unsigned value with 13 fraction bits below 8. It stands for 2 * lengthFactor * (1 - r) / (iProbes - 1), and is 0 when iProbes is 1.
16. Each step component is formed from the major component c (cu for step_u, cv for step_v) and K. It is +0, whatever c is, when N = 1 or K = 0, and also when c is zero or subnormal. It is 0x7FC00000 when c is a NaN, and the infinity of the sign of c when c is infinite. Otherwise, with c8 = 128 + (fraction field of c >> 16) and T = c8 * K, it is the exact value (-1)^sign(c) * T * 2^(e - 147), where e is the biased exponent field of c. T has at most 24 bits, so the value is exact in fp32. A magnitude below 2^-126 gives +0 and one of 2^128 or more gives the infinity of the sign of c.

The step is in normalised units, so no division by the texture size is needed. Its length in texels is close to 2 (M - m') / (N - 1), where m' is the widened minor radius.

Weight row
^^^^^^^^^^

17. With Z4 = (Z >> 7) - 4, which is fProbes truncated to two fraction bits and scaled by 4, the lane's weight row is min(max(Z4, 4 iProbes - 3), 4 iProbes) - 4, a number from 0 to 60. A lane with N = 1 uses row 0.

The weight of probe n is WT[row][floor((\|n\| + 1) / 2)]. Row w belongs to the probe count N_w = 1 for w = 0 and (w + 7) >> 2 otherwise, and to the nominal fProbes F = (w + 4) / 4. For w > 0 the relative weight of column c is g_c = exp(-2 d^2) with d = \|n\| (F - 1) / ((F + 1)(N_w - 1)), where \|n\| = 2c for an odd N_w and 2c - 1 for an even one. This is the distance of Section 3.1 in units of the major radius for a footprint with M / m = (F + 1) / 2, with alpha = 2. S is the sum of g over all N_w probes, so the centre column of an odd count is counted once and every other column twice. The target of the centre column is 128 g_0 / S and that of every other column 256 g_c / S, so the targets sum to 128. Each column gets the floor of its target in units, and the units that remain go one each to the columns with the largest fractional parts, the lower column first on a tie. The weight of the centre column is twice its unit count and that of any other column is its unit count, so the weights of a row's N_w probes sum to exactly 256. Row 0 is the single probe with weight 256. The table is generated by ``scripts/gen_tables.py`` and reads as follows (row, N_w, then columns 0 upward; columns not listed are 0 and never used):

.. code-block:: text

    0   1  256
    1   2    0 128
    2   2    0 128
    3   2    0 128
    4   2    0 128
    5   3  102  77
    6   3  108  74
    7   3  112  72
    8   3  116  70
    9   4    0  80  48
   10   4    0  81  47
   11   4    0  83  45
   12   4    0  84  44
   13   5   72  59  33
   14   5   72  60  32
   15   5   74  60  31
   16   5   74  60  31
   17   6    0  59  44  25
   18   6    0  60  44  24
   19   6    0  61  44  23
   20   6    0  61  44  23
   21   7   54  48  34  19
   22   7   54  48  34  19
   23   7   54  49  34  18
   24   7   56  49  33  18
   25   8    0  47  39  27  15
   26   8    0  47  39  27  15
   27   8    0  47  39  27  15
   28   8    0  48  39  26  15
   29   9   42  40  32  22  13
   30   9   44  40  32  22  12
   31   9   44  40  32  22  12
   32   9   44  41  32  21  12
   33  10    0  39  34  26  18  11
   34  10    0  39  34  26  18  11
   35  10    0  39  34  26  18  11
   36  10    0  39  34  26  18  11
   37  11   36  34  29  22  15  10
   38  11   36  35  29  22  15   9
   39  11   36  35  29  22  15   9
   40  11   36  35  29  22  15   9
   41  12    0  33  30  25  19  13   8
   42  12    0  33  30  25  19  13   8
   43  12    0  33  30  25  19  13   8
   44  12    0  33  30  25  19  13   8
   45  13   32  30  26  22  16  11   7
   46  13   32  30  26  22  16  11   7
   47  13   32  30  26  22  16  11   7
   48  13   32  30  26  22  16  11   7
   49  14    0  29  27  23  19  14  10   6
   50  14    0  29  27  23  19  14  10   6
   51  14    0  29  27  23  19  14  10   6
   52  14    0  29  27  23  19  14  10   6
   53  15   28  26  24  20  16  13   9   6
   54  15   28  26  24  20  17  12   9   6
   55  15   28  26  24  21  16  12   9   6
   56  15   28  26  24  21  16  12   9   6
   57  16    0  25  24  21  18  15  11   8   6
   58  16    0  25  24  22  18  15  11   8   5
   59  16    0  25  24  22  18  15  11   8   5
   60  16    0  25  24  22  18  15  11   8   5

Special cases
^^^^^^^^^^^^^

Derivatives that are all zero, or whose vectors are all shorter than one texel, give M0 = m = ONE. With lengthFactor at most 1, and under rule 1 with blurFactor at least 1 and blurFactor * aliasFactor at least 1, this gives Z = 1024, a single probe and lod_raw = 0, so magnification is one trilinear probe of the base level with no blur. A NaN derivative is a zero part, an infinite one a part of (63, 4095). A quad whose lanes have different counts issues max(N) probe cycles, and a lane that has finished is masked. Point, bilinear and trilinear lanes have N = 1, row 0 and a zero step.

Probe positions
~~~~~~~~~~~~~~~

A lane with N probes places them at n = -(N - 1), -(N - 3), ..., N - 1, so n is odd for an even count and even for an odd count. Probe n is at u + (n / 2) * step_u and v + (n / 2) * step_v, each the exact value rounded once to fp32 with round to nearest even. A result below 2^-126 in magnitude becomes zero of its sign, a result of 2^128 or more becomes infinity, and an exact cancellation gives +0. When n is 0 or the step is zero or subnormal the position is the centre itself, with a subnormal centre read as zero. A NaN centre or a NaN step used by the probe gives 0x7FC00000. An infinite centre stays infinite unless the offset is the opposite infinity, which gives 0x7FC00000. A lane that has finished its probes while others continue contributes nothing to the later probe cycles. The step of an anisotropic lane is the stepping vector of step 16 of anisotropic filtering. Every point, bilinear and trilinear lane has one probe at its centre.

Layer
~~~~~

A 2D texture uses layer 0. A 2D array uses layer floor(r + 0.5), computed exactly and clamped to [0, layer count - 1]. NaN selects layer 0 and infinities clamp. A cube map takes its layer from Cube maps.

Cube maps
~~~~~~~~~

A cube map is a texture of type 2 whose six layers are its faces, in the order +X, -X, +Y, -Y, +Z, -Z (layers 0 to 5). A lane's direction is (x, y, z) = (u, v, r) of the request. The lane is filtered on one face, selected by its direction, with the face coordinates s and t in place of u and v and with face-space derivatives in place of the texture-space ones. The sampler's wrap modes are ignored, and no texel of a cube map is a border texel. Subnormal inputs read as zero of their sign.

Face selection
^^^^^^^^^^^^^^

The magnitudes of x, y and z are compared, a NaN component counting as zero. The major axis is z when \|z\| >= \|x\| and \|z\| >= \|y\|, y when \|y\| >= \|x\|, and x otherwise. The face is the positive face of that axis when the sign bit of the major component is clear, and the negative face when it is set. A NaN major component counts as positive. The face defines two signed components sc and tc and the major magnitude A of any vector P = (x, y, z):

.. list-table::
   :header-rows: 1

   * - Face
     - Layer
     - sc(P)
     - tc(P)
     - A(P)
   * - +X
     - 0
     - -z
     - -y
     - x
   * - -X
     - 1
     - z
     - -y
     - -x
   * - +Y
     - 2
     - x
     - z
     - y
   * - -Y
     - 3
     - x
     - -z
     - -y
   * - +Z
     - 4
     - x
     - -y
     - z
   * - -Z
     - 5
     - -x
     - -y
     - -z

sc, tc and A without an argument are those of the lane's own direction, so A > 0 unless the lane is degenerate. Applied to another vector, A(P) can be negative. A lane is degenerate when A is zero or any component of its direction is infinite or NaN. A degenerate lane samples the centre of its face (s = t = 0.5) with four zero derivatives.

Centre
^^^^^^

The face coordinates of the lane are s = (sc + A) / (2A) and t = (tc + A) / (2A), each the exact quotient rounded once to fp32 with round to nearest even. A result below 2^-126 gives +0. Because \|sc\| <= A and \|tc\| <= A, both lie in [0, 1].

Derivatives
^^^^^^^^^^^

Each lane has a pair of vectors (P, Q) for its x derivative and one for its y derivative:

* With ``req_deriv_explicit``, P is the lane's explicit derivative vector (``req_dudx``, ``req_dvdx``, ``req_drdx`` for x, the d/dy fields for y) and Q is the lane's own direction.
* Without it, P and Q are the directions of two lanes of the quad. For x, lanes 0 and 1 use P = lane 1 and Q = lane 0, and lanes 2 and 3 use P = lane 3 and Q = lane 2. For y, lanes 0 and 2 use P = lane 2 and Q = lane 0, and lanes 1 and 3 use P = lane 3 and Q = lane 1. The fine differences of Derivatives above are not used.

The quotient-rule numerators are

   Ns = sc(P) * A(Q) - sc(Q) * A(P) and Nt = tc(P) * A(Q) - tc(Q) * A(P),

with sc, tc and A of the lane's own face. With explicit derivatives this is dsc * A - sc * dA, and with implicit ones it equals the numerator of the quotient rule applied to the difference of the two directions, with no difference taken first. Each numerator is the exact difference of the two exact products, rounded once to 24 significant bits with round to nearest even. The numerator has no exponent range of its own, because products of fp32 values stay within 2^-300 and 2^256, so only the derivative D below is limited to the fp32 range. An exact zero gives +0. When an operand is NaN, an infinity is multiplied by zero, or two infinities of the same sign are subtracted, the numerator is NaN. Other infinite operands follow IEEE 754 and give an infinite numerator.

An implicit pair whose two directions lie more than a quarter turn apart on the lane's face, that is A(P) <= 0 or A(Q) <= 0, would alias the whole cube between two pixels. Both numerators of such a pair are then +infinity, whatever the other rules give, so the lane takes the coarsest level. A NaN A(P) or A(Q) does not make the pair aliasing, and -0 and -infinity do. A pair with a degenerate lane follows the rules above, so a NaN or infinite direction of the other lane gives a NaN or infinite numerator, which Level of detail reads as a zero part or a saturated part.

The face-space derivative is D = N / (2 A^2), with A of the lane's own direction, and is formed with a reciprocal table instead of a divide. With A = 2^e * (1 + F / 2^23), where e is the unbiased exponent and F the fraction field, i = F >> 15 and j = (F >> 5) & 1023:

   GQ[i] = round(2^18 / (1 + i / 256)^2) for i = 0 to 256, and q = GQ[i] - (((GQ[i] - GQ[i + 1]) * j) >> 10).

q / 2^18 approximates 1 / (1 + F / 2^23)^2 to about 16 bits. D is the exact value N * q * 2^(-2e - 19) truncated toward zero to 24 significant bits, as an fp32 value. A magnitude below 2^-126 gives +0 and one of 2^128 or more the infinity of the sign of N. A NaN numerator gives 0x7FC00000 and an infinite one the infinity of its sign (+infinity for the aliasing pair above). The four derivatives are ds/dx and dt/dx from Ns and Nt of the x pair, and ds/dy and dt/dy from those of the y pair. The lanes of one quad can lie on different faces, and each lane uses its own face for both of its pairs.

The four derivatives take the place of du/dx, dv/dx, du/dy and dv/dy in Level of detail and Anisotropic filtering, with W = H the face size. A parallel vector pair gives numerators at the rounding level of fp32, so derivatives along the direction give zero footprint. The Feline stepping vector of step 16 is then in face coordinates, and the probes of Probe positions are placed from the centre (s, t). The layer of the lane is its face, and the Layer rule above does not apply.

Folding
^^^^^^^

Each probe of a cube lane is projected onto a face before its texel coordinates are formed. A point of the face plane that lies past an edge by a depth of D half faces is, as a direction, a point of the adjacent face at depth D / (1 + D) from the shared edge, with its offset from the face centre along the edge scaled by 1 / (1 + D). For example, the point (1, y, 1 + D) past edge s0 of +X has sc = 1 / (1 + D) and tc = -y / (1 + D) on +Z. The fold computes this with a reciprocal table:

1. U = floor(s * 2^32), clamped to [-2^32, 2^33 - 1], and V from t likewise. NaN gives 0, and the infinities clamp like other values.
2. The probe is inside its face when 0 <= U <= 2^32 and 0 <= V <= 2^32, and stays there. A probe on an edge or a corner is inside.
3. Otherwise the depths past the face are d_U = -U when U < 0, U - 2^32 when U > 2^32 and 0 otherwise, and d_V from V likewise. The probe is folded once, across an edge of the u axis when d_U >= d_V and of the v axis otherwise. The edge is s0 when U < 0 and s1 when U > 2^32 on the u axis, t0 when V < 0 and t1 when V > 2^32 on the v axis. The depth is d = max(d_U, d_V), so 1 <= d <= 2^32, and the coordinate along the edge is w = V for s0 and s1 and w = U for t0 and t1, as step 1 gives it and not clamped to the face.
4. The reciprocal r approximates 2^24 / (1 + d / 2^31). It is interpolated in the table R of 1025 entries, R[i] = round(2^33 / (512 + i)) for i = 0 to 1024, with i = d >> 22 and j = (d >> 10) & 4095:

   r = R[i] - (((R[i] - R[i + 1]) * j) >> 12)

   The product is exact and the shift truncates. When i = 1024, d is 2^32 and j is 0, so r = R[1024] and no entry R[1025] is read. No entry lies on a rounding tie. R[0] = 2^24, R[1024] = 5,592,405, and R[i] - R[i + 1] lies between 3,644 and 32,704, so the product is at most 15 by 12 bits. r never increases with d and lies in [5,592,405, 2^24], a 25-bit value.
5. The coordinate across the shared edge is a = 2^31 - 128 * r, which is d * r / 2^24 rewritten: for the exact reciprocal both equal 2^31 * d / (2^31 + d), and this form needs no product. a lies in [0, 1,431,655,808]. The coordinate along the shared edge is l = 2^31 + floor((w - 2^31) * r / 2^24), clamped to [0, 2^32]. The product of the 34-bit signed w - 2^31 and the 25-bit r is exact, and the floor rounds toward minus infinity.
6. The edge table below gives the adjacent face, the edge of it that is shared and whether the along coordinate is reversed. On the adjacent face the coordinate across the shared edge is a for a shared edge s0 or t0 and 2^32 - a for s1 or t1, and the coordinate along it is l, or 2^32 - l when reversed. For a shared edge s0 or s1 the new U is the across coordinate and the new V the along coordinate, and for t0 or t1 the other way round.

The folded coordinates differ from the projection of the same point by less than 2^12, which is 2^-20 of the face and under 1/64 texel at 16384 texels. Every depth up to 2^32 lands short of the centre line of the adjacent face, at most two thirds of the way from the edge, so no probe is held at the centre line and none reaches the opposite half. A probe past both edges of a corner is folded across the edge of its greater depth, because its direction points into that adjacent face. Its along coordinate, scaled by r, lands inside that face up to the rounding of r, and the clamp of l removes the rest. No probe is clamped on its own face.

The probe's face is then its layer, and steps 3 and 4 of Texel coordinates turn m = U and m = V into texel indices and fractions for each level, with W_j = H_j the face size at level L_j. Step 5 does not apply. The indices lie in [-1, W_j]. The texels of the footprint are not projected, and a texel outside the face is taken as follows:

* A texel with exactly one index outside [0, W_j - 1] is read from the adjacent face across that edge (s0 for x = -1, s1 for x = W_j, t0 for y = -1, t1 for y = W_j). With w = y for s0 and s1 and w = x for t0 and t1, its index along the shared edge is w, or W_j - 1 - w when reversed, and its index across it is 0 for a shared edge s0 or t0 and W_j - 1 for s1 or t1. For a shared edge s0 or s1 the across index is the new x and the along index the new y, and for t0 or t1 the other way round.
* A texel with both indices outside takes the nearest texel inside the probe's face, (min(max(x, 0), W_j - 1), min(max(y, 0), W_j - 1)).

Each texel keeps the weight that Weights gives its position in the footprint, and it is read from the level of its footprint and from its own face as the layer. A footprint at an edge thus reads two faces and one at a corner three, and no texel is read outside the addressed level and the six faces.

.. list-table:: Cube edge table
   :header-rows: 1

   * - Face
     - Edge
     - Adjacent face
     - Shared edge
     - Along reversed
   * - +X
     - s0
     - +Z
     - s1
     - no
   * - +X
     - s1
     - -Z
     - s0
     - no
   * - +X
     - t0
     - +Y
     - s1
     - yes
   * - +X
     - t1
     - -Y
     - s1
     - no
   * - -X
     - s0
     - -Z
     - s1
     - no
   * - -X
     - s1
     - +Z
     - s0
     - no
   * - -X
     - t0
     - +Y
     - s0
     - no
   * - -X
     - t1
     - -Y
     - s0
     - yes
   * - +Y
     - s0
     - -X
     - t0
     - no
   * - +Y
     - s1
     - +X
     - t0
     - yes
   * - +Y
     - t0
     - -Z
     - t0
     - yes
   * - +Y
     - t1
     - +Z
     - t0
     - no
   * - -Y
     - s0
     - -X
     - t1
     - yes
   * - -Y
     - s1
     - +X
     - t1
     - no
   * - -Y
     - t0
     - +Z
     - t1
     - no
   * - -Y
     - t1
     - -Z
     - t1
     - yes
   * - +Z
     - s0
     - -X
     - s1
     - no
   * - +Z
     - s1
     - +X
     - s0
     - no
   * - +Z
     - t0
     - +Y
     - t1
     - no
   * - +Z
     - t1
     - -Y
     - t0
     - no
   * - -Z
     - s0
     - +X
     - s1
     - no
   * - -Z
     - s1
     - -X
     - s0
     - no
   * - -Z
     - t0
     - +Y
     - t0
     - yes
   * - -Z
     - t1
     - -Y
     - t1
     - yes

The table is the unfolding of the cube across each edge: a point just past edge s0 of +X, for example, is a point of +Z near its edge s1 at the same t.

Texel coordinates
~~~~~~~~~~~~~~~~~

Each lane is filtered in its level L and, when the blend fraction is not zero, also in level L + 1. The steps below are those of 2D textures and 2D arrays. Cube maps replace steps 1, 2 and 5 by the folding of Cube maps. For level L_j (j = 0 or 1) the size is W_j = max(1, W >> L_j) by H_j = max(1, H >> L_j). For the u axis:

1. U = floor(u * 2^32), an exact integer. NaN gives U = 0. Infinities give U = 0 for repeat and mirror, and for clamp to edge +inf gives m = 2^32 and -inf gives m = 0. For clamp to border U is clamped to [-2^32, 2^33 - 1], so +inf gives 2^33 - 1 and -inf gives -2^32.
2. The wrapped coordinate m (32 fraction bits) is U mod 2^32 for repeat. For mirror, with f = U mod 2^32 and odd = floor(U / 2^32) mod 2, m is 2^32 - f when odd is set and f otherwise. For clamp to edge m is 0 when U < 0, 2^32 when U >= 2^32, and U otherwise. For clamp to border m is the clamped U and keeps its sign.
3. t = floor(m * W_j / 2^24) is the position in texels with 8 fraction bits, rounded toward minus infinity.
4. Bilinear and trilinear filtering take t' = t - 128, x0 = floor(t' / 256), fx = t' & 255 and x1 = x0 + 1. Point filtering takes x0 = floor(t / 256) and fx = 0.
5. A texel index of -1 becomes W_j - 1 under repeat and 0 under mirror and clamp to edge. An index of W_j becomes 0 under repeat and W_j - 1 under mirror and clamp to edge. Under clamp to border the index is kept.

The v axis gives y0, y1 and fy in the same way with H_j and the v wrap mode. A texel whose x is below 0 or at least W_j, or whose y is below 0 or at least H_j, is a border texel. A border texel reads no memory, so it causes no memory access and no fill error. It enters the filter with its own weight and the sampler's border colour in place of a texel. A footprint can therefore be part border and part texture, and a coordinate below -1 or at least 2 on a clamp-to-border axis gives only border texels on that axis. Point filtering reads only texel x0 at row y0, which is a border texel when x0 or y0 lies outside the level.

Weights
~~~~~~~

A lane's probe reads up to eight texels. Texel k (0 to 7) lies in level j = k[2] at row y of index k[1] and column x of index k[0]. Its weight is the exact product wx * wy * wl * wp, where wx is fx_j when k[0] is set and 256 - fx_j otherwise, wy likewise with fy_j and k[1], wl is the blend fraction when k[2] is set and 256 minus it otherwise, and wp is the probe weight, WT[row][floor((\|n\| + 1) / 2)] of the anisotropic weight row, which is 256 for a single probe. The weights of one probe sum to exactly wp * 2^24, and the probe weights of a lane sum to 256, so the weights of a lane over all its probes sum to exactly 2^32. A texel whose weight is zero is not read, so it causes no memory access and no error.

The sampler's probe filter selects the axis weights. The rule above is the bilinear probe filter. With the Gaussian probe filter, and for bilinear, trilinear and anisotropic filtering, wx is G[fx_j] when k[0] is clear and 256 - G[fx_j] when it is set, and wy is G[fy_j] when k[1] is clear and 256 - G[fy_j] when it is set. Point filtering ignores the probe filter. G is the Gaussian e^(-2 d^2), with the constant 2 that Section 1 of "Feline: Fast Elliptical Lines for Anisotropic Texture Mapping" uses for its pixel filter and d in texels, truncated to the two texels of the axis and normalised. With d = f / 256 the distance from the centre of column 0, e^(-2 d^2) / (e^(-2 d^2) + e^(-2 (1 - d)^2)) = 1 / (1 + e^(-2 (1 - 2d))), so for f = 0 to 255

   G[f] = floor(256 / (1 + e^(-2 (1 - f / 128))) + 0.5)

No entry lies within 0.002 of a rounding tie, so double precision evaluation gives the table exactly. G[0] is 225, G[128] is 128, G[255] is 31 and G[256 - f] = 256 - G[f]. Every axis weight is at least 31, so with the Gaussian probe filter all four texels of each level in use are read. The two weights of an axis sum to 256, so the weights of a probe still sum to exactly wp * 2^24, and the two levels are blended by wl as with bilinear probes.

Decode
~~~~~~

Every texel is decoded to four fp16 channels R, G, B and A, each the exact value of its code rounded to nearest even. R32F is the exception and keeps its fp32 value.

.. list-table::
   :header-rows: 1

   * - Format
     - Channels
   * - RGBA8 unorm
     - c / 255
   * - RGBA8 snorm
     - max(c / 127, -1) with c signed
   * - RGBA8 sRGB
     - R, G and B through the sRGB curve (c/255/12.92 up to 0.04045, else ((c/255 + 0.055)/1.055)^2.4), A as unorm
   * - RGB10A2
     - R, G, B over 1023, A over 3
   * - RG16
     - R, G over 65535, B = 0, A = 1.0
   * - RGBA16F
     - as stored
   * - R32F
     - R is the stored fp32 value, a subnormal read as zero of its sign, G, B and A are not used
   * - BC1, BC3
     - R, G, B and A are block codes c (below), each c / 255
   * - BC4
     - R is a block code c over 255, G = B = 0, A = 1.0
   * - BC5
     - R and G are block codes c over 255, B = 0, A = 1.0

Block formats
^^^^^^^^^^^^^

A BC element is one 4x4 block of texels, read as a little-endian integer B of 64 bits (BC1, BC4) or 128 bits (BC3, BC5). Texel (x, y) has index i = 4 (y & 3) + (x & 3) in its block. The block decode gives 8-bit codes c by integer arithmetic, and each code becomes c / 255 exactly as for RGBA8 unorm. Only the unsigned BC4 and BC5 forms are supported.

.. list-table::
   :header-rows: 1

   * - Format
     - Bits of B
   * - BC1
     - colour block B[63:0] gives R, G, B and A
   * - BC3
     - channel block B[63:0] gives A, colour block B[127:64] gives R, G and B (its alpha code is not used)
   * - BC4
     - channel block B[63:0] gives R
   * - BC5
     - channel block B[63:0] gives R, channel block B[127:64] gives G

A colour block C (64 bits) holds the endpoints c0 = C[15:0] and c1 = C[31:16] and the 2-bit selector s = C[33 + 2i : 32 + 2i] of texel i. An endpoint holds red in bits 15:11, green in bits 10:5 and blue in bits 4:0, and is expanded by bit replication to r = (r5 << 3) | (r5 >> 2), g = (g6 << 2) | (g6 >> 4) and b = (b5 << 3) | (b5 >> 2). With e0 and e1 the expanded endpoints, each of R, G and B is:

.. list-table::
   :header-rows: 1

   * - s
     - Four-colour mode
     - Three-colour mode
   * - 0
     - e0, alpha 255
     - e0, alpha 255
   * - 1
     - e1, alpha 255
     - e1, alpha 255
   * - 2
     - floor((2 e0 + e1 + 1) / 3), alpha 255
     - floor((e0 + e1 + 1) / 2), alpha 255
   * - 3
     - floor((e0 + 2 e1 + 1) / 3), alpha 255
     - 0, alpha 0

BC1 uses the four-colour mode when c0 > c1 as unsigned 16-bit integers and the three-colour mode otherwise. The colour block of BC3 always uses the four-colour mode.

A channel block D (64 bits) holds the endpoints a0 = D[7:0] and a1 = D[15:8] and the 3-bit selector s = D[18 + 3i : 16 + 3i] of texel i. Its code is:

.. list-table::
   :header-rows: 1

   * - s
     - a0 > a1
     - a0 <= a1
   * - 0
     - a0
     - a0
   * - 1
     - a1
     - a1
   * - 2 to 5
     - floor(((8 - s) a0 + (s - 1) a1 + 3) / 7)
     - floor(((6 - s) a0 + (s - 1) a1 + 2) / 5)
   * - 6
     - floor((2 a0 + 5 a1 + 3) / 7)
     - 0
   * - 7
     - floor((a0 + 6 a1 + 3) / 7)
     - 255

The means over 3, 5 and 7 are thus rounded to the nearest integer and never fall on a tie, and the mean of two rounds a half up.

Border colour
^^^^^^^^^^^^^

A texel that clamp to border places outside the level takes the sampler's border colour instead of memory data. The colour is converted for the texture's format as below, and is then compared and filtered like a decoded texel.

1. Each fp32 channel is rounded to fp16 with round to nearest even. An fp32 subnormal is read as zero of its sign, fp16 subnormal results are kept, a result beyond the fp16 range gives infinity of its sign, and NaN gives 0x7E00.
2. For RGBA8 unorm and sRGB, RGB10A2, RG16, BC1, BC3, BC4 and BC5 each channel is clamped to [0, 1]. NaN, -0 and every negative value give +0, and every value above 1.0 gives 1.0.
3. For RGBA8 snorm each channel is clamped to [-1, 1]. NaN gives +0, every value below -1.0 gives -1.0 and every value above 1.0 gives 1.0. Other values, -0 included, are kept.
4. RGBA16F keeps the rounded channels.
5. Channels that the format lacks take the values its decode gives them: B = 0 and A = 1.0 for RG16 and BC5, G = B = 0 and A = 1.0 for BC4.
6. R32F takes the R channel as fp32, a subnormal read as zero of its sign.

The sRGB curve is not applied to the border colour, and the BC1 alpha is not reduced to 0 or 1. A border colour equal to a decoded colour of the format passes unchanged, so a constant texture with that border colour returns its colour exactly in every wrap mode.

Depth compare
~~~~~~~~~~~~~

When the sampler enables depth compare, every texel that is read is replaced by the outcome of a compare before it is filtered. The compared value D is the texel's decoded R channel at its exact fp16 value, or the fp32 value for R32F. A border texel compares the R channel of its converted border colour. The reference is the lane's ``req_ref`` (fp32), with a subnormal read as zero of its sign. The sampler's compare function decides whether the texel passes:

.. list-table::
   :header-rows: 1

   * - Function
     - Passes when
   * - 0 never
     - never
   * - 1 less
     - ref < D
   * - 2 equal
     - ref = D
   * - 3 less or equal
     - ref <= D
   * - 4 greater
     - ref > D
   * - 5 not equal
     - ref != D
   * - 6 greater or equal
     - ref >= D
   * - 7 always
     - always

The compare is of real values, so -0 equals +0 and the infinities are the extreme values. When ref or D is NaN, functions 1, 2, 3, 4 and 6 fail and function 5 passes. A passing texel becomes R = G = B = A = 1.0 and a failing one R = G = B = +0 with A = 1.0, in fp16, or 1.0 and +0 in fp32 for R32F. These texels are then filtered as in Filter, so bilinear, trilinear and anisotropic filtering return the weighted fraction of passing texels. The lane returns this visibility in R, G and B with A = 1.0, or in bits 31:0 for R32F. A texel with zero weight is not read and takes no part.

Filter
~~~~~~

For each lane and channel of the fp16 formats the block forms the exact sum S of weight times texel over every texel of every probe of the quad and returns S / 2^32 rounded once to fp16 with round to nearest even. A constant texture therefore returns its exact colour in every mode (a constant -0 returns +0). Only texels with a non-zero weight take part. Subnormal results are kept, and a sum of exactly zero returns +0. When a texel holds a NaN, or both infinities occur, the channel is 0x7E00. Otherwise an infinity returns that infinity.

R32F accumulation
^^^^^^^^^^^^^^^^^

An R32F lane is not summed exactly, because the fp32 exponent range would need a sum of over 300 bits. It is accumulated in an extended float instead and rounded once at the end. The extended float of a lane is a window W, its exponent e, a sticky bit s and flags for NaN, +inf, -inf and -0. W is a 64-bit two's complement integer that stands for W * 2^(e - 182), so the product of a weight and a significand at exponent e is an integer in units of W. The 64 bits hold the 24 bits of a significand, the 32 fraction bits of a weight, 7 carry bits for the 128 terms that a lane can sum (16 probe cycles of 8 texels) and a sign. Because the weights of a lane sum to at most 2^32, \|W\| stays below 2^57 and W never overflows.

A texel takes part when its weight w is not zero. A texel with a zero weight takes no part at all: it sets no flag and has no effect on the exponent, so a zero-weight texel of any value beside weighted ones (at a texel centre, or at a whole LOD) changes nothing. The R channel of a texel that takes part, with a subnormal read as zero of its sign, enters as follows:

.. list-table::
   :header-rows: 1

   * - R channel
     - Enters as
   * - finite, not zero
     - a term with sign bit b, biased exponent E (1 to 254) and significand M = 2^23 + fraction field
   * - +0
     - a term with E = 0 and M = 0
   * - -0
     - a term with E = 0 and M = 0
   * - NaN
     - no term, sets the NaN flag
   * - +inf
     - no term, sets the +inf flag
   * - -inf
     - no term, sets the -inf flag

The -0 flag is set when every texel of the lane that takes part is -0 and at least one does.

Probe cycle i of a lane with N probes holds its probe n = 2i - (N - 1), so the probes are added from the most negative n upward. A lane that has finished takes no part in later probe cycles. The first probe cycle of a lane starts from W = 0, e = 0 and s = 0, and every probe cycle is then added in four steps:

1. The cycle exponent e_c is the largest E among the terms of the cycle, or 0 when it has none. The new exponent is e' = max(e, e_c).
2. The window is realigned to e': W becomes floor(W / 2^(e' - e)), an arithmetic right shift, and s is set when W was not a multiple of 2^(e' - e), that is, when a bit shifted out was one. A shift of 64 or more leaves 0 or -1.
3. Every term of the cycle adds T = floor((-1)^b * w * M / 2^(e' - E)) to W, and sets s when w * M is not a multiple of 2^(e' - E). The terms of a cycle are added exactly, so their order does not matter.
4. e becomes e'.

s is never cleared within a quad. Every discarded part is zero or positive, so the exact sum V = sum of (-1)^b * w * M * 2^(E - 182) over the lane's terms is at least W * 2^(e - 182), and equal to it exactly when s is clear. After the last probe cycle e is the largest E among all terms of the lane. When every term of a lane has the same exponent nothing is shifted, so W = V * 2^(182 - e) and s is clear.

The result is decided in the order of the table below.

.. list-table::
   :header-rows: 1

   * - Condition
     - Result
   * - NaN flag set, or both infinity flags set
     - 0x7FC00000
   * - +inf flag set
     - 0x7F800000
   * - -inf flag set
     - 0xFF800000
   * - -0 flag set
     - 0x80000000
   * - otherwise
     - x = (W + s / 2) * 2^(e - 182), rounded to 24 significant bits with round to nearest even and no lower exponent bound. A rounded magnitude below 2^-126, and x = 0, return +0.

The sticky bit thus counts as half a unit of W, below its last bit, so that a discarded remainder is never taken for an exact tie. x never rounds beyond the fp32 range, because \|V\| is at most the largest magnitude among the lane's terms and W differs from V by less than 144 units of W. The lane returns the value in bits 31:0 with bits 63:32 zero.

A constant finite R32F texture returns its exact value in every filter mode and at every probe count, because its terms share one exponent and their weights sum to 2^32, so W = (-1)^b * M * 2^32 and s is clear. A constant texture of +inf, -inf or NaN returns 0x7F800000, 0xFF800000 or 0x7FC00000, and a constant -0 (or negative subnormal) texture returns 0x80000000. Depth compare gives texels of 1.0 (E = 127) and +0 only, so W = 2^23 times the sum of passing weights with s clear, and the visibility is that sum over 2^32 rounded once to 24 significant bits, as Depth compare states.

Ordering
--------

Responses leave in the order the requests were accepted, always. Wherever two operations meet on one resource the outcome is as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Quad whose descriptor read is in flight
     - The quad and every later quad wait in the request queue until the read completes. Later quads in the request queue are still looked up, issue their own reads and merge onto reads in flight.
   * - Quads that use one index while its read is in flight
     - Every quad looked up after the miss and before the read completes is merged onto it and uses the same descriptor, unless an invalidate of its kind or a replacement of the entry that holds the index comes between them. Only one read of the index is in flight at a time, except that a look-up after an invalidate of its kind, or after the entry of the index has been replaced, reads the index again while an older read is still in flight.
   * - Descriptor read fails while quads are merged onto it
     - The quad that issued the read gets an error response, and so does every quad merged onto it. The quads merged onto a read of index i are a run of consecutive quads that use i, in request order, directly after the quad that issued it. A quad accepted later than the edge at which the last beat of the failed read transfers is never merged onto it. Of the quads that use i and are accepted between the issuing quad and that edge, the first ones (possibly none) are merged and get an error response, and the rest never use the failed read: the first of them misses and reads i again, and the others use that read or a later one.
   * - Descriptor invalidate while quads are in flight
     - The look-up state of the invalidated kind is cleared at the edge after the APB write completes, and quads accepted from that edge on use only descriptors read from memory after it. A quad accepted earlier uses, for each invalidated kind, either the descriptor that it would have used without the invalidate, or one read after the invalidate, always a whole descriptor of one read. The texture and sampler descriptors of a quad are decided separately. Among the quads accepted earlier that use one index, those that use a descriptor read after the invalidate come after those that use the earlier one, in request order. A read in flight at the invalidate completes for the quads already merged onto it, and no quad looked up after the invalidate uses it.
   * - Texel invalidate while quads and fills are in flight
     - Every line becomes unmatchable at the edge after the APB write completes. Quads accepted from that edge on read only texels fetched after it. Quads accepted earlier may see either. Fills in flight complete for the quads holding their lines.
   * - Parameter set write while quads are in flight
     - A quad uses one whole set. Quads accepted from the edge after the write completes use the new value, and quads accepted earlier may use either.
   * - Table base write while quads are in flight
     - A descriptor read uses one whole base. A read issued for a quad accepted after the write completes uses the new base. Cached descriptors are kept until an invalidate.
   * - Two descriptors aliasing one buffer
     - Both read the same bytes. Texels are cached by address, so no stale copy arises.
   * - Fills returning in any order
     - No visible effect except timing.
   * - Memory written by another agent
     - Seen only after a texel or descriptor invalidate, as above. A fill that is in flight while its line is written may return bytes from before and after the write, so a quad accepted before the invalidate may mix old and new texels of one line.
   * - Reads of one line by many quads
     - Each quad reads the data of the fill its lookup found. A quad that looks up a line after its fill failed refetches it.

Errors
------

Every accepted request gets exactly one response. An error never removes a request from the pipeline or changes the order.

.. list-table::
   :header-rows: 1

   * - Cause
     - Response
   * - Descriptor read returns SLVERR or DECERR on any beat
     - error and data zero for the quad that issued the read and for every quad merged onto it, the index is not held and a later look-up reads it again, ERROR bit 0 (texture) or 1 (sampler) set once per failed read
   * - Descriptor fails a check
     - error, data zero, ERROR bit 2 or 3
   * - Texel fill returns SLVERR or DECERR on either beat
     - error and data zero for every quad that reads a texel with non-zero weight from that fill, ERROR bit 4
   * - APB access refused
     - PSLVERR, no effect

Reset
-----

``rst_n`` clears the block at once. While it is low, and until the internal reset is released, ``req_ready``, ``resp_valid``, ``m_axi_arvalid``, ``m_axi_rready`` and ``s_apb_pready`` are low. Each is driven from a flop cleared by the internal reset, so no port accepts a transfer before the logic behind it has left reset. Counting the first rising edge of ``clk`` at which ``rst_n`` is high as edge 1, the internal reset is released at edge 2 and ``req_ready``, ``m_axi_rready`` and ``s_apb_pready`` rise at edge 3, so the first transfer on each port can complete at edge 4.

A reset abandons every request in flight without a response and clears the descriptor caches, the texel cache state and all registers. Descriptor reads in flight are abandoned with their slots, and every index is read again at its first use after the reset. RAM contents are not cleared and are never read before they are written. The block has one clock domain and one reset. The AXI interconnect and memory must be reset together with the block, because a read beat issued before the reset could otherwise complete a new read with the same ID.

Performance
-----------

A quad that hits in the descriptor and texel caches returns its response 32 + (Nmax - 1) cycles after its request, where Nmax is the largest probe count of its lanes, unless it waits behind an older quad. The count runs from the edge at which the request transfers to the edge at which ``resp_valid`` is first high. Quads issue back to back at one per Nmax cycles. With no output backpressure, a hitting quad's response is first high at the later of 32 + (Nmax - 1) cycles after its request and Nmax cycles after the previous quad's response. This holds in every filter mode, format, wrap mode and texture type, at wrap seams and at cube edges and corners too, because the texel cache serves every probe cycle in one cycle. Every point, bilinear and trilinear quad has Nmax = 1. A quad hits in the texel cache when every line that it looks up is held, with its fill complete, in the tag bank where the placement rules below put it.

A quad that misses, or that finds one of its lines held while the line's fill is still in flight (hit under miss), waits for that fill. Counting the edge at which the last R beat of the fill transfers as edge 0, the line is written into the texel cache at edge 3 and a quad that waits for it reads it at edge 4 at the earliest, never at the edge of the write. From that read the quad takes 9 more edges to its response, as a quad that hits does from its own read, so ``resp_valid`` is first high at edge 13 at the earliest. A single-probe quad whose last fill is this one, with no older quad in flight, responds exactly at edge 13, after a failed fill too. Quads that wait for fills return in request order like every other quad.

A quad whose descriptors hit also waits for any older quad that waits for a descriptor read. Descriptor misses are looked up ahead of the oldest quad, with up to 16 texture and 16 sampler reads in flight, so a run of quads that use N new descriptors of one kind waits about N / 16 memory latencies rather than N.

The block sustains at least 0.9 quads per cycle on the following streaming workload, with no output backpressure and a memory that answers every read after a fixed 160 cycles:

* 1:1 trilinear filtering of an RGBA8 texture with a full mip chain, so each lane reads about one new level 0 texel per pixel;
* quads walked either in tiles of 8x8 quads, tile after tile, or in scanline order over a screen region at most 512 texels wide.

A wider scanline walk cannot keep a row of level 0 lines resident between the quad rows that use it, so lines are fetched more than once and the AXI read port, not the cache, limits the rate.

Cache placement
~~~~~~~~~~~~~~~

The placement of lines decides which lookups hit, which lines are fetched, and which quads see a fill error, so it is given here. A texel that is read (non-zero weight, not a border texel) is served from one line, held in one tag bank. The tag banks form two groups of four, and a texel of level L_j uses group L_j mod 2. For the element (ex, ey) of a texel, its line coordinates (lx, ly) and its element row r within the line are:

.. list-table::
   :header-rows: 1

   * - E
     - lx
     - ly
     - r
   * - 4
     - ex >> 2
     - ey >> 2
     - ey & 3
   * - 8
     - ex >> 2
     - ey >> 1
     - ey & 1
   * - 16
     - ex >> 1
     - ey >> 1
     - ey & 1

Two texels of one lane and level lie on the same line when their layers and their (lx, ly) are equal. The layer of a cube texel is its own face. The placement is chosen per lane and level from the texels that the lane reads in that level:

* Natural placement puts the line of a texel in tag bank 2 * (ly & 1) + (lx & 1) of the group.
* Corner placement puts the line of texel k in tag bank 2 * k[1] + k[0] of the group, the number of its corner (0 top left, 1 top right, 2 bottom left, 3 bottom right).

Corner placement is used exactly when the read texels of the lane in that level include two texels on different lines with the same natural tag bank, or two texels on one line whose element rows differ and have equal parity (r & 1). Otherwise natural placement is used. Under corner placement a line read by two texels is looked up in both of their tag banks. Within its tag bank the line is in set ((lx >> 1) & 15) ^ (((ly >> 1) & 3) << 2) ^ ((ly >> 3) & 3) ^ L_j ^ (layer & 15), and it matches a lookup only with the same line address (byte address >> 6) and the same element size.

A line can therefore be held in several tag banks at once, and each copy is another line with its own fill. A lookup finds only the copy in the tag bank where its placement puts it, so a corner-placed footprint hits only when the line of each of its corners is held in that corner's tag bank, and a line already held in its natural tag bank is fetched again into a corner's tag bank. A failed fill marks only its own copy: a quad sees the error when one of its read texels is served from that copy, and a quad served from another copy of the same line does not.

Each set holds four lines. A miss takes the first way, counting from the set's rotating pointer, whose line is held by no quad that has yet to read it and is looked up by no other lane of the same probe cycle, and the pointer then moves to the way after it. A miss waits while no way qualifies. Reset sets every pointer to way 0.
