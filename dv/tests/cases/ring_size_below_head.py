def scenario(p):
    p.size(10)
    p.seed(142)
    p.noise(rms=20)
    p.ring(0, base=0x10000000, size=0x10000)
    p.configure(0, integ_length=64, sk_m=16)

    # ring start at tail 0xC000, so head reads 0xC000
    p.write(10, 'RING0_CONTROL', 0)
    p.write(10, 'RING0_TAIL', 0xC000)
    p.write(10, 'RING0_CONTROL', 1)
    p.read(40, 'RING0_HEAD', 0xC000)

    # The size falls below head while the ring is inactive and empty. Head keeps
    # its value until the next ring start loads it from the new tail.
    p.write(60, 'RING0_CONTROL', 0)
    p.write(60, 'RING0_SIZE', 0xA000)
    p.read(90, 'RING0_HEAD', 0xC000)
    p.write(120, 'RING0_TAIL', 0x4000)
    p.write(120, 'RING0_CONTROL', 1)
    p.read(150, 'RING0_HEAD', 0x4000)

    # five ring 0 records, the fourth and fifth across the new ring end
    p.start(300)
    p.at_spectrum(400, 40, 'stop')
    p.run(300 + 430 * p.frame_cycles)
    return p.build()
