# A STOP while a START is held cancels it. The cancelled START must never
# start a run, so the next run carries the config count after the first run's
# and no record of a run in between. A second START while the chain still
# drains is held again, and its start is taken from the PPS count and sample
# offset in its first record headers, because the specification times it from
# internal signals only. The model checks it against the drain window and then
# checks every record and STATUS read exactly.
def scenario(p):
    p.size(10)
    p.seed(163)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.start(100)
    frame = p.frame_cycles

    p.at_spectrum(150, 10, 'stop')
    p.at_spectrum(150, 20, 'W', 'CONTROL', 0x1)
    p.at_spectrum(150, 40, 'R', 'STATUS')
    # STOP while the START is held: never refused, and STATUS bits 0 to 2 clear
    p.at_spectrum(151, 40, 'stop')
    p.at_spectrum(151, 44, 'R', 'STATUS')
    p.at_spectrum(151, 48, 'R', 'STATUS', 0, 0x7)

    # held again, still draining
    p.at_spectrum(151, 120, 'W', 'CONTROL', 0x1)
    for offset in range(140, 300, 20):
        p.at_spectrum(151, offset, 'R', 'STATUS')
    for offset in range(300, 9 * frame, 2):
        p.at_spectrum(151, offset, 'R', 'STATUS')
    p.at_spectrum(200, 40, 'stop', run=1)
    p.run(100 + 380 * frame)
    return p.build()
