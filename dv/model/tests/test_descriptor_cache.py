from model import CptModel, SamplerDescriptor, TextureDescriptor
from model.descriptors import DESCRIPTOR_ENTRIES, DescriptorCache
from model.memory import RESP_SLVERR


def counting_read(log, value="descriptor", failed=False):
    def read():
        log.append(1)
        return (None, True) if failed else (value, False)
    return read


def test_indices_sharing_low_bits_are_held_together():
    cache = DescriptorCache()
    for _ in range(5):
        for index in (5, 69, 133, 197):
            cache.look_up(index, counting_read([]))
    assert cache.reads == [5, 69, 133, 197]


def test_sixty_four_held_then_a_sixty_fifth_replaces_one_not_the_previous():
    cache = DescriptorCache()
    for index in range(10, 10 + DESCRIPTOR_ENTRIES):
        cache.look_up(index, counting_read([]))
    for index in range(10, 10 + DESCRIPTOR_ENTRIES):
        cache.look_up(index, counting_read([]))
    assert len(cache.reads) == DESCRIPTOR_ENTRIES and not cache.replaced
    previous = 10 + DESCRIPTOR_ENTRIES - 1
    cache.look_up(200, counting_read([]))
    assert cache.replaced and cache.reads[-1] == 200
    assert cache.holds(previous) and cache.holds(200) and len(cache.entries) == DESCRIPTOR_ENTRIES


def test_failed_read_is_not_held_and_is_read_again():
    cache = DescriptorCache()
    assert cache.look_up(7, counting_read([], failed=True)) == (None, True)
    assert not cache.holds(7)
    assert cache.look_up(7, counting_read([])) == ("descriptor", False)
    assert cache.reads == [7, 7] and cache.failed == [7]


def test_invalidate_and_reset_clear_the_held_indices():
    model = CptModel()
    model.tex_base, model.smp_base = 0x10, 0x20
    model.memory.write(model.texture_address(3), TextureDescriptor(width=8, height=8, levels=4).pack())
    model.memory.write(model.sampler_address(4), SamplerDescriptor().pack())
    for _ in range(2):
        model.texture(3)
        model.sampler(4)
    assert model.texture_cache.reads == [3] and model.sampler_cache.reads == [4]
    model.invalidate(1)
    model.texture(3)
    model.sampler(4)
    assert model.texture_cache.reads == [3, 3] and model.sampler_cache.reads == [4]
    model.memory.set_error(model.sampler_address(9), RESP_SLVERR)
    assert model.sampler(9) == (None, True)
    model.reset()
    assert not model.texture_cache.holds(3) and not model.sampler_cache.holds(4)
